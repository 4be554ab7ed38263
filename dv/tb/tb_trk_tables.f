// paths are relative to the repository root
rtl/trk/sacq_trk_log_table.v
rtl/trk/sacq_trk_cn0_table.v
dv/tb/tb_check_pkg.sv
dv/tb/trk/tb_trk_tables.sv
