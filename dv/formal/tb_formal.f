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
rtl/common/sacq_fifo_checker.sv
rtl/common/sacq_ram_checker.sv
rtl/seq/sacq_seq_checker.sv
-f dv/formal/checkers.f
dv/formal/formal_fifo.sv
dv/formal/formal_async_fifo.sv
dv/formal/formal_arb.sv
dv/formal/formal_code_ram.sv
dv/formal/formal_seq.sv
dv/formal/tb_formal.sv
