// paths are relative to the repository root
-f rtl/models/models.f
rtl/common/sacq_async_fifo.v
rtl/common/sacq_clock_gate.v
rtl/common/sacq_fifo.v
rtl/common/sacq_ram_access.v
rtl/common/sacq_ram_sp.v
rtl/common/sacq_sync.v
rtl/seq/sacq_arb.v
rtl/seq/sacq_code_ram.v
rtl/seq/sacq_seq.v
rtl/seq/sacq_frame_issue.v
rtl/seq/sacq_row_collect.v
rtl/seq/sacq_retire.v
rtl/seq/sacq_serial_multiplier.v
rtl/common/sacq_reset_sync.v
rtl/trk/sacq_trk_bit_fifo.v
rtl/trk/sacq_trk_bridge.v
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
rtl/common/sacq_fifo_checker.sv
rtl/common/sacq_ram_checker.sv
rtl/seq/sacq_seq_checker.sv
-f dv/formal/checkers.f
dv/formal/formal_fifo.sv
dv/formal/formal_async_fifo.sv
dv/formal/formal_arb.sv
dv/formal/formal_code_ram.sv
dv/formal/formal_seq.sv
dv/formal/formal_trk_bit_fifo.sv
dv/formal/formal_trk_handoff.sv
dv/formal/formal_trk_channel.sv
dv/formal/formal_trk_bridge.sv
dv/formal/formal_trk_loop.sv
dv/formal/tb_formal.sv
