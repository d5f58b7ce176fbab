// Lint waivers

`verilator_config

// Package constants and shared functions serve every unit, and no single build reads all of
// them. The functions take whole structs and read only the fields that their rule needs.
lint_off -rule UNUSEDPARAM -file "*rtl/zt_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/zt_pkg.sv"

// A function that takes a whole struct reads only the fields that it checks
lint_off -rule UNUSEDSIGNAL -file "*rtl/*" -match "Bits of function variable are not used*"

// Checkers bind to the full port list of their unit and read only the ports that they check
lint_off -rule UNUSEDSIGNAL -file "*rtl/assert/*"

// Reset synchronizers and the slice reset sequencer drive resets from flops that are themselves
// reset asynchronously, by design: assertion is asynchronous and release is synchronous.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/zt_rst_sync.sv"
lint_off -rule SYNCASYNCNET -file "*rtl/zt_slice_rst.sv"
lint_off -rule SYNCASYNCNET -file "*rtl/zt_cluster.sv"


// The prefetcher registers the whole training report for its second stage, which reads the page,
// context and miss fields. Its valid, hit and accuracy bits are handled in the first stage.
lint_off -rule UNUSEDSIGNAL -file "*rtl/zt_pref.sv" -match "*'report_q'*"

// The atomic unit takes the whole AXI ID of an R beat and reads only the bits that name a walker
// context, which are fewer than the ID's bits in builds with fewer than eight contexts
lint_off -rule UNUSEDSIGNAL -file "*rtl/zt_ptw_atomic.sv" -match "*'arrive_id'*"
