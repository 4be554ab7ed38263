// paths are relative to the repository root
+incdir+dv/tb/trk
-f rtl/models/models.f
-f rtl/sacq_trk.f
-f rtl/trk_checkers.f
dv/tb/tb_check_pkg.sv
dv/tb/trk/tb_trk_regs_pkg.sv
dv/tb/trk/tb_trk_design_pkg.sv
dv/tb/trk/tb_trk_pkg.sv
dv/tb/trk/tb_trk_power.sv
dv/tb/trk/tb_trk_if.sv
dv/tb/trk/tb_trk_env.sv
dv/tb/trk/tb_trk_monitors.sv
dv/tb/trk/tb_trk_cover.sv
dv/tb/trk/tb_trk.sv
