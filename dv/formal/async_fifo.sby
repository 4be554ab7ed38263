[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 30
multiclock on

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -D FORMAL --top formal_async_fifo -G ADDR_W=2 -G WIDTH=2 formal_async_fifo.sv sacq_async_fifo_props.sv sacq_async_fifo.v sacq_sync.v sacq_clock_gate.v
prep -top formal_async_fifo
setundef -undriven -anyseq w:*_props.watch w:*_props.watch_*_free
check -assert

[files]
dv/formal/formal_async_fifo.sv
dv/formal/sacq_async_fifo_props.sv
rtl/common/sacq_async_fifo.v
rtl/common/sacq_sync.v
rtl/common/sacq_clock_gate.v
