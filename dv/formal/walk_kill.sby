[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 3
cover: mode cover
cover: depth 16

[engines]
proof: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -G WALK_CTX=2 --top zt_ptw_formal zt_pkg.sv zt_ptw_pkg.sv zt_ptw_arb.sv zt_ptw_pte_decode.sv zt_ptw_beat.sv zt_ptw_step.sv zt_ptw_issue.sv zt_ptw_atomic.sv zt_ptw_ctx.sv zt_wcache_free.sv zt_ptw.sv zt_ptw_formal.sv zt_ptw_kill_track.sv zt_ptw_kill_formal.sv
prep -top zt_ptw_formal

[files]
rtl/zt_pkg.sv
rtl/zt_ptw_pkg.sv
rtl/zt_ptw_arb.sv
rtl/zt_ptw_pte_decode.sv
rtl/zt_ptw_beat.sv
rtl/zt_ptw_step.sv
rtl/zt_ptw_issue.sv
rtl/zt_ptw_atomic.sv
rtl/zt_ptw_ctx.sv
rtl/zt_ptw.sv
dv/formal/zt_wcache_ports.svh
dv/formal/zt_wcache_free.sv
dv/formal/zt_ptw_formal.sv
rtl/assert/zt_ptw_kill_track.sv
dv/formal/zt_ptw_kill_formal.sv
