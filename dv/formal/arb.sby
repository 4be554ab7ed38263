[tasks]
control
data
reach

[options]
control: mode prove
data: mode bmc
data: depth 10
reach: mode cover
reach: depth 10

[engines]
control: abc pdr
data: smtbmc yices
reach: smtbmc yices

[script]
control: read_slang -D FORMAL -D SACQ_FORMAL_CUT_RAM -I . --top formal_arb -G BANKS=2 formal_arb.sv sacq_arb_props.sv sacq_ram_access_props.sv sacq_arb.v sacq_ram_access.v sacq_ram_sp.v fakeram_256x128.v
data: read_slang -D FORMAL -I . --top formal_arb -G BANKS=2 formal_arb.sv sacq_arb_props.sv sacq_ram_access_props.sv sacq_arb.v sacq_ram_access.v sacq_ram_sp.v fakeram_256x128.v
reach: read_slang -D FORMAL -I . --top formal_arb -G BANKS=2 formal_arb.sv sacq_arb_props.sv sacq_ram_access_props.sv sacq_arb.v sacq_ram_access.v sacq_ram_sp.v fakeram_256x128.v
control: blackbox fakeram_256x128
control: hierarchy -top formal_arb
control: cutpoint -blackbox
prep -top formal_arb
setundef -undriven -anyseq w:*_props.watch w:*_props.watch_*_free
check -assert

[files]
dv/formal/formal_arb.sv
dv/formal/sacq_arb_props.sv
dv/formal/sacq_ram_access_props.sv
rtl/seq/sacq_arb.v
rtl/common/sacq_ram_access.v
rtl/common/sacq_ram_sp.v
rtl/models/fakeram_256x128.v
rtl/include/sacq_defs.vh
