// paths are relative to the repository root
-f rtl/models/models.f
rtl/common/sacq_clock_gate.v
rtl/common/sacq_ram_access.v
rtl/common/sacq_ram_sp.v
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
rtl/common/sacq_ram_checker.sv
rtl/trk/sacq_trk_loop_checker.sv
dv/tb/trk/tb_trk_loop.sv
