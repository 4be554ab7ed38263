[tasks]
order
reach

[options]
order: mode bmc
order: depth 24
reach: mode cover
reach: depth 24

[engines]
order: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -D FORMAL -I . --top formal_seq formal_seq.sv sacq_seq_props.sv sacq_seq.v sacq_frame_issue.v sacq_row_collect.v sacq_retire.v sacq_serial_multiplier.v
prep -top formal_seq
setundef -undriven -anyseq w:*_props.watch w:*_props.watch_*_free
check -assert

[files]
dv/formal/formal_seq.sv
dv/formal/sacq_seq_props.sv
rtl/seq/sacq_seq.v
rtl/seq/sacq_frame_issue.v
rtl/seq/sacq_row_collect.v
rtl/seq/sacq_retire.v
rtl/seq/sacq_serial_multiplier.v
rtl/include/sacq_defs.vh
