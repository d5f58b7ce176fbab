[tasks]
proof

[options]
proof: mode prove

[engines]
proof: abc pdr

[script]
read_slang --top zt_l2_fill_formal zt_pkg.sv zt_l2tlb_l3.sv zt_l2_fill_formal.sv
prep -top zt_l2_fill_formal

[files]
rtl/zt_pkg.sv
rtl/zt_l2tlb_l3.sv
dv/formal/zt_l2_fill_formal.sv
