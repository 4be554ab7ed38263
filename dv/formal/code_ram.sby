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
control: read_slang -D FORMAL -D SACQ_FORMAL_CUT_RAM -I . --top formal_code_ram -G CODE_SLOTS=2 formal_code_ram.sv sacq_code_ram_props.sv sacq_ram_access_props.sv sacq_code_ram.v sacq_ram_access.v sacq_ram_sp.v
data: read_slang -D FORMAL -I . --top formal_code_ram -G CODE_SLOTS=2 formal_code_ram.sv sacq_code_ram_props.sv sacq_ram_access_props.sv sacq_code_ram.v sacq_ram_access.v sacq_ram_sp.v
reach: read_slang -D FORMAL -I . --top formal_code_ram -G CODE_SLOTS=2 formal_code_ram.sv sacq_code_ram_props.sv sacq_ram_access_props.sv sacq_code_ram.v sacq_ram_access.v sacq_ram_sp.v
prep -top formal_code_ram
setundef -undriven -anyseq w:*_props.watch w:*_props.watch_*_free
check -assert

[files]
dv/formal/formal_code_ram.sv
dv/formal/sacq_code_ram_props.sv
dv/formal/sacq_ram_access_props.sv
rtl/seq/sacq_code_ram.v
rtl/common/sacq_ram_access.v
rtl/common/sacq_ram_sp.v
rtl/include/sacq_defs.vh
