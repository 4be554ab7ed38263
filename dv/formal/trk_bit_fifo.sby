[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 40

[engines]
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
read_slang -D FORMAL -I . --top formal_trk_bit_fifo formal_trk_bit_fifo.sv sacq_trk_bit_fifo_props.sv sacq_trk_bit_fifo.v
prep -top formal_trk_bit_fifo
setundef -undriven -anyseq w:*_props.watch w:*_props.watch_*_free
techmap t:$shiftx
setundef -anyseq
check -assert

[files]
dv/formal/formal_trk_bit_fifo.sv
dv/formal/sacq_trk_bit_fifo_props.sv
rtl/trk/sacq_trk_bit_fifo.v
rtl/include/sacq_trk_defs.vh
