[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 3
cover: mode cover
cover: depth 22

[engines]
proof: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D ZT_PWR_CONTRACT -G CORES=2 -G SQ_DEPTH=2 --top zt_hub_formal zt_pkg.sv zt_hub_apb.sv zt_hub_core.sv zt_hub.sv zt_hub_formal.sv zt_hub_replay_track.sv zt_hub_replay_formal.sv
prep -top zt_hub_formal

[files]
rtl/zt_pkg.sv
rtl/zt_hub_apb.sv
rtl/zt_hub_core.sv
rtl/zt_hub.sv
dv/formal/zt_hub_formal.sv
rtl/assert/zt_hub_replay_track.sv
dv/formal/zt_hub_replay_formal.sv
