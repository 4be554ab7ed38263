[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 24

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -D FORMAL -I . --top formal_trk_channel formal_trk_channel.sv sacq_trk_channel_props.sv sacq_trk_channel.v sacq_trk_code_gen.v
prep -top formal_trk_channel
cutpoint w:dut.epoch w:dut.arm_reached w:dut.seed_late w:dut.lag_end
check -assert

[files]
dv/formal/formal_trk_channel.sv
dv/formal/sacq_trk_channel_props.sv
rtl/trk/sacq_trk_channel.v
rtl/trk/sacq_trk_code_gen.v
rtl/include/sacq_trk_defs.vh
