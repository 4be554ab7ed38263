// paths are relative to the repository root
+incdir+dv/harness
-f rtl/models/models.f
-f rtl/sacq_small.f
// the tracking block's modules are found by name in rtl/trk
-y rtl/trk
-y rtl/common
+libext+.v
-f rtl/checkers.f
-f rtl/trk_checkers.f
dv/tb/tb_regs_pkg.sv
dv/tb/sys/tb_system.sv
dv/tb/sys/tb_system_dpi.cpp
dv/harness/sacq_signal.cpp
dv/harness/sacq_track_signal.cpp
