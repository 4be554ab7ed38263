// paths are relative to the repository root
+incdir+dv/tb
-f rtl/models/models.f
-f rtl/sacq_small.f
-f rtl/checkers.f
dv/tb/tb_check_pkg.sv
dv/tb/tb_regs_pkg.sv
dv/tb/tb_design_pkg.sv
dv/tb/tb_pkg.sv
dv/tb/tb_if.sv
dv/tb/tb_measure.sv
dv/tb/tb_power.sv
dv/tb/tb_cover.sv
dv/tb/tb_env.sv
dv/tb/tb_fft_monitor.sv
dv/tb/tb_fine_monitor.sv
dv/tb/tb_detector_monitor.sv
dv/tb/tb_bank_probe.sv
dv/tb/tb.sv
