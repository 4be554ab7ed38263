// paths are relative to the repository root
rtl/trk/sacq_trk_loop_checker.sv
