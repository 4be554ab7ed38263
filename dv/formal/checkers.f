// paths are relative to the repository root
dv/formal/sacq_fifo_props.sv
dv/formal/sacq_async_fifo_props.sv
dv/formal/sacq_arb_props.sv
dv/formal/sacq_code_ram_props.sv
dv/formal/sacq_ram_access_props.sv
dv/formal/sacq_seq_props.sv
dv/formal/sacq_trk_bit_fifo_props.sv
dv/formal/sacq_trk_bridge_props.sv
dv/formal/sacq_trk_handoff_props.sv
dv/formal/sacq_trk_channel_props.sv
dv/formal/sacq_trk_loop_props.sv
dv/formal/sacq_trk_loop_arb_props.sv
