// Coverage scope of the testbench builds

`verilator_config

// Leave the checkers, macro models and testbench code without line and branch points, because
// make coverage measures rtl/ and rtl/lib/ only. Covergroups keep their bins.
coverage_off -file "*rtl/assert/*"
coverage_off -file "*rtl/macros/*"
coverage_off -file "*dv/*"
