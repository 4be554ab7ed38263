[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 80

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -D FORMAL -I . --top formal_trk_loop formal_trk_loop.sv sacq_trk_loop_props.sv sacq_trk_loop.v sacq_trk_loop_arb.v sacq_trk_loop_seq.v sacq_trk_loop_state.v sacq_trk_loop_freq.v sacq_trk_loop_disc.v sacq_trk_loop_filter.v sacq_trk_loop_lock.v sacq_trk_loop_bits.v sacq_trk_loop_cn0.v sacq_trk_loop_alu.v sacq_trk_loop_update.v sacq_trk_cordic.v sacq_trk_scale.v sacq_trk_log.v sacq_trk_log_table.v sacq_trk_cn0_table.v sacq_ram_access.v sacq_ram_sp.v fakeram_256x64.v
hierarchy -top formal_trk_loop
prep -top formal_trk_loop
cutpoint w:dut.estimate w:dut.close w:dut.cordic_done w:dut.cross_wait
techmap t:$shiftx
setundef -anyseq
check -assert

[files]
dv/formal/formal_trk_loop.sv
dv/formal/sacq_trk_loop_props.sv
rtl/trk/sacq_trk_loop.v
rtl/trk/sacq_trk_loop_arb.v
rtl/trk/sacq_trk_loop_seq.v
rtl/trk/sacq_trk_loop_state.v
rtl/trk/sacq_trk_loop_freq.v
rtl/trk/sacq_trk_loop_disc.v
rtl/trk/sacq_trk_loop_filter.v
rtl/trk/sacq_trk_loop_lock.v
rtl/trk/sacq_trk_loop_bits.v
rtl/trk/sacq_trk_loop_cn0.v
rtl/trk/sacq_trk_loop_alu.v
rtl/trk/sacq_trk_loop_update.v
rtl/trk/sacq_trk_cordic.v
rtl/trk/sacq_trk_scale.v
rtl/trk/sacq_trk_log.v
rtl/trk/sacq_trk_log_table.v
rtl/trk/sacq_trk_cn0_table.v
rtl/common/sacq_ram_access.v
rtl/common/sacq_ram_sp.v
rtl/models/fakeram_256x64.v
rtl/include/sacq_trk_defs.vh
rtl/include/sacq_trk_loop_defs.vh
