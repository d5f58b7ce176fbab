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
read_slang --top zt_l2_mark_formal zt_pkg.sv zt_l2tlb_arb.sv zt_l2tlb_array_free.sv zt_l2tlb_mshr.sv zt_l2tlb_l3.sv zt_l2tlb_fill.sv zt_l2tlb_repl.sv zt_l2tlb_drain.sv zt_l2tlb.sv zt_l2_mark_formal.sv zt_l2tlb_mark_track.sv zt_l2tlb_mark_formal.sv
prep -top zt_l2_mark_formal

[files]
rtl/zt_pkg.sv
rtl/zt_l2tlb_arb.sv
rtl/zt_l2tlb_mshr.sv
rtl/zt_l2tlb_l3.sv
rtl/zt_l2tlb_fill.sv
rtl/zt_l2tlb_repl.sv
rtl/zt_l2tlb_drain.sv
rtl/zt_l2tlb.sv
dv/formal/zt_l2tlb_array_free.sv
dv/formal/zt_l2_mark_formal.sv
rtl/assert/zt_l2tlb_mark_track.sv
dv/formal/zt_l2tlb_mark_formal.sv
