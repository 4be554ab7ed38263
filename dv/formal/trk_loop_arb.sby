[tasks]
small
full
reach

[options]
small: mode prove
full: mode prove
reach: mode cover
reach: depth 16

[engines]
small: abc pdr
full: abc pdr
reach: smtbmc yices

[script]
small: read_slang -D FORMAL --top formal_trk_loop_arb -G CHANNELS=4 -G CHANNEL_W=2 formal_trk_loop_arb.sv sacq_trk_loop_arb_props.sv sacq_trk_loop_arb.v
full: read_slang -D FORMAL --top formal_trk_loop_arb formal_trk_loop_arb.sv sacq_trk_loop_arb_props.sv sacq_trk_loop_arb.v
reach: read_slang -D FORMAL --top formal_trk_loop_arb formal_trk_loop_arb.sv sacq_trk_loop_arb_props.sv sacq_trk_loop_arb.v
prep -top formal_trk_loop_arb
check -assert

[files]
dv/formal/formal_trk_loop_arb.sv
dv/formal/sacq_trk_loop_arb_props.sv
rtl/trk/sacq_trk_loop_arb.v
