[tasks]
apb
hit
apb_reach
hit_reach

[options]
apb: mode prove
hit: mode prove
apb_reach: mode cover
apb_reach: depth 34
hit_reach: mode cover
hit_reach: depth 34
multiclock on

[engines]
apb: abc pdr
hit: abc pdr
apb_reach: smtbmc yices
hit_reach: smtbmc yices

[script]
apb: read_slang -D FORMAL -I . --top formal_trk_bridge -G NARROW=1 -G HITS=0 formal_trk_bridge.sv sacq_trk_bridge_props.sv sacq_trk_bridge.v sacq_sync.v sacq_reset_sync.v
hit: read_slang -D FORMAL -I . --top formal_trk_bridge -G NARROW=1 -G APB=0 formal_trk_bridge.sv sacq_trk_bridge_props.sv sacq_trk_bridge.v sacq_sync.v sacq_reset_sync.v
apb_reach: read_slang -D FORMAL -D SACQ_FORMAL_NO_HITS -I . --top formal_trk_bridge -G NARROW=1 -G HITS=0 formal_trk_bridge.sv sacq_trk_bridge_props.sv sacq_trk_bridge.v sacq_sync.v sacq_reset_sync.v
hit_reach: read_slang -D FORMAL -D SACQ_FORMAL_NO_APB -I . --top formal_trk_bridge -G NARROW=1 -G APB=0 formal_trk_bridge.sv sacq_trk_bridge_props.sv sacq_trk_bridge.v sacq_sync.v sacq_reset_sync.v
prep -top formal_trk_bridge
check -assert

[files]
dv/formal/formal_trk_bridge.sv
dv/formal/sacq_trk_bridge_props.sv
rtl/trk/sacq_trk_bridge.v
rtl/common/sacq_sync.v
rtl/common/sacq_reset_sync.v
rtl/include/sacq_trk_defs.vh
