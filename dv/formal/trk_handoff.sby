[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 12

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -D FORMAL -I . --top formal_trk_handoff formal_trk_handoff.sv sacq_trk_handoff_props.sv sacq_trk_handoff.v sacq_trk_prn_table.v
prep -top formal_trk_handoff
cutpoint w:dut.stepped
check -assert

[files]
dv/formal/formal_trk_handoff.sv
dv/formal/sacq_trk_handoff_props.sv
rtl/trk/sacq_trk_handoff.v
rtl/trk/sacq_trk_prn_table.v
rtl/include/sacq_trk_defs.vh
