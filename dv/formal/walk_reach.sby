[tasks]
proof
cover

[options]
proof: mode prove
cover: mode cover
cover: depth 16

[engines]
proof: abc pdr
cover: smtbmc yices

[script]
read_slang -G WALK_CTX=2 --top zt_ptw_formal zt_pkg.sv zt_ptw_pkg.sv zt_ptw_arb.sv zt_ptw_pte_decode.sv zt_ptw_beat.sv zt_ptw_step.sv zt_ptw_issue.sv zt_ptw_atomic.sv zt_ptw_ctx.sv zt_wcache_bounded.sv zt_ptw.sv zt_ptw_formal.sv zt_ptw_reach_formal.sv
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
dv/formal/zt_wcache_bounded.sv
dv/formal/zt_ptw_formal.sv
dv/formal/zt_ptw_reach_formal.sv
