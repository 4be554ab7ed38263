// paths are relative to the repository root
rtl/trk/sacq_trk_bridge_checker.sv
rtl/trk/sacq_trk_regs_checker.sv
rtl/trk/sacq_trk_bit_fifo_checker.sv
rtl/trk/sacq_trk_channel_checker.sv
rtl/trk/sacq_trk_handoff_checker.sv
rtl/trk/sacq_trk_loop_checker.sv
