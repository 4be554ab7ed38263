// paths are relative to the repository root
// the fine bank's modules are found by name in rtl/fine
-f rtl/models/models.f
rtl/common/sacq_async_fifo.v
rtl/common/sacq_clock_gate.v
rtl/common/sacq_fifo.v
rtl/common/sacq_ram_sp.v
rtl/common/sacq_reset_sync.v
rtl/common/sacq_sync.v
-y rtl/fine
+libext+.v
rtl/common/sacq_fifo_checker.sv
rtl/common/sacq_ram_checker.sv
rtl/fine/sacq_fine_checker.sv
dv/tb/fine/tb_fine.sv
