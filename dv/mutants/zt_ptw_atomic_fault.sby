[tasks]
proof
cover

[options]
proof: mode prove
proof: depth 1
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top zt_ptw_atomic_fault_formal zt_pkg.sv zt_ptw_pkg.sv zt_ptw_atomic.sv zt_ptw_atomic_fault.sv zt_ptw_atomic_fault_formal.sv
prep -top zt_ptw_atomic_fault_formal

[files]
rtl/zt_pkg.sv
rtl/zt_ptw_pkg.sv
rtl/zt_ptw_atomic.sv
dv/mutants/zt_ptw_atomic_fault_formal.sv
$ZT_FAULT_DIR/zt_ptw_atomic_fault.sv
