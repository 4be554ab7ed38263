// paths are relative to the repository root
rtl/trk/sacq_trk_channel_checker.sv
rtl/trk/sacq_trk_handoff_checker.sv
