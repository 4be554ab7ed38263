// paths are relative to the repository root
rtl/common/sacq_clock_gate.v
rtl/common/sacq_ram_access.v
rtl/common/sacq_ram_sp.v
rtl/common/sacq_reset_sync.v
rtl/common/sacq_sample_counter.v
rtl/common/sacq_sync.v
rtl/trk/sacq_trk_bridge.v
rtl/trk/sacq_trk_regs.v
rtl/trk/sacq_trk_bit_fifo.v
rtl/trk/sacq_trk_handoff.v
rtl/trk/sacq_trk_prn_table.v
rtl/trk/sacq_trk_channel.v
rtl/trk/sacq_trk_code_gen.v
rtl/trk/sacq_trk_loop.v
rtl/trk/sacq_trk_loop_arb.v
rtl/trk/sacq_trk_loop_seq.v
rtl/trk/sacq_trk_loop_state.v
rtl/trk/sacq_trk_loop_freq.v
rtl/trk/sacq_trk_loop_disc.v
rtl/trk/sacq_trk_loop_filter.v
rtl/trk/sacq_trk_loop_lock.v
rtl/trk/sacq_trk_loop_bits.v
rtl/trk/sacq_trk_loop_cn0.v
rtl/trk/sacq_trk_loop_alu.v
rtl/trk/sacq_trk_loop_update.v
rtl/trk/sacq_trk_cordic.v
rtl/trk/sacq_trk_scale.v
rtl/trk/sacq_trk_log.v
rtl/trk/sacq_trk_log_table.v
rtl/trk/sacq_trk_cn0_table.v
rtl/trk/sacq_trk_power.v
rtl/trk/sacq_trk.v
