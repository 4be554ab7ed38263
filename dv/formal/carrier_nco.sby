[tasks]
equal
reach

[options]
equal: mode prove
equal: depth 4
reach: mode cover
reach: depth 8

[engines]
equal: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . --top miter_carrier_nco miter_carrier_nco.sv sacq_carrier_nco_gold.v sacq_carrier_nco.v
prep -top miter_carrier_nco
setundef -init -zero
check -assert

[files]
dv/formal/miter_carrier_nco.sv
dv/formal/sacq_carrier_nco_gold.v
rtl/resampler/sacq_carrier_nco.v
rtl/include/sacq_defs.vh
