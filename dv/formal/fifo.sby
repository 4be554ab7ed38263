[tasks]
depth1
depth3
depth4
reach

[options]
depth1: mode prove
depth3: mode prove
depth4: mode prove
reach: mode cover
reach: depth 12

[engines]
depth1: abc pdr
depth3: abc pdr
depth4: abc pdr
reach: smtbmc yices

[script]
depth1: read_slang -D FORMAL --top formal_fifo -G DEPTH=1 -G WIDTH=2 formal_fifo.sv sacq_fifo_props.sv sacq_fifo.v
depth3: read_slang -D FORMAL --top formal_fifo -G DEPTH=3 -G WIDTH=2 formal_fifo.sv sacq_fifo_props.sv sacq_fifo.v
depth4: read_slang -D FORMAL --top formal_fifo -G DEPTH=4 -G WIDTH=2 formal_fifo.sv sacq_fifo_props.sv sacq_fifo.v
reach: read_slang -D FORMAL --top formal_fifo -G DEPTH=3 -G WIDTH=2 formal_fifo.sv sacq_fifo_props.sv sacq_fifo.v
prep -top formal_fifo
setundef -undriven -anyseq w:*_props.watch w:*_props.watch_*_free
check -assert

[files]
dv/formal/formal_fifo.sv
dv/formal/sacq_fifo_props.sv
rtl/common/sacq_fifo.v
