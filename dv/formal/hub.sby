[tasks]
proof
cover

[options]
proof: mode prove
cover: mode cover
cover: depth 40

[engines]
proof: abc pdr
cover: smtbmc yices

[script]
read_slang -D ZT_PROVE_HUB -G CORES=2 -G SQ_DEPTH=4 --top zt_hub_formal zt_pkg.sv zt_sync.sv zt_pwr.sv zt_hub_apb.sv zt_hub_core.sv zt_hub.sv zt_hub_formal.sv zt_hub_held_track.sv zt_hub_sync_formal.sv
prep -top zt_hub_formal

[files]
rtl/zt_pkg.sv
rtl/lib/zt_sync.sv
rtl/zt_pwr.sv
rtl/zt_hub_apb.sv
rtl/zt_hub_core.sv
rtl/zt_hub.sv
dv/formal/zt_hub_formal.sv
rtl/assert/zt_hub_held_track.sv
dv/formal/zt_hub_sync_formal.sv
