# Zaragoza-TLB timing constraints (ASAP7, times in ps)

set clock_period 3125.0
set lookup_input_max [expr {0.15 * $clock_period}]
set port_input_max [expr {0.30 * $clock_period}]
set port_output_max [expr {0.30 * $clock_period}]
set port_input_min 20.0
set port_output_min -20.0

# Clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_uncertainty -hold 20.0 [get_clocks clk]

# Port delays count from the clock as it reaches the block's own registers, because the flops
# outside sit on the same tree. The reference is the last flop of the always-on reset
# synchronizer, a kept module whose names stay the same through synthesis and layout, so the
# ports follow the tree at each corner once it is built and count from the ideal clock before.
set port_reference [get_pins {u_aon_rst_sync/chain_q[1]*/CLK}]

set data_inputs [all_inputs -no_clocks]
set lookup_inputs [get_ports {lsu_dtlb_req* ifu_itlb_req* core_tlb_ctx*}]
set async_inputs [get_ports {rst_n core_rst_n* core_ret_rst_n*}]

# Add req, bit 2 of each core's power request. State stays timed, as it is read when req acts.
set request_bits 0
foreach port [get_ports pctl_pwr_req*] {
  if {[regexp {\[([0-9]+)\]$} [get_full_name $port] -> bit] && ($bit % 3 == 2)} {
    lappend async_inputs $port
    incr request_bits
  }
}
if {$request_bits == 0} {
  error "zt_cluster.sdc: no req bit found among the pctl_pwr_req ports"
}

# Port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Inputs from flops of the core, the L2 cache, the PMP and the APB bridge
set_input_delay -max $port_input_max -clock clk -reference_pin $port_reference $data_inputs
set_input_delay -min $port_input_min -clock clk -reference_pin $port_reference $data_inputs

# The lookup ports launch from the LSU and IFU flops, which leaves most of the cycle to the CAM
set_input_delay -max $lookup_input_max -clock clk -reference_pin $port_reference $lookup_inputs

# Outputs are driven from flops
set_output_delay -max $port_output_max -clock clk -reference_pin $port_reference [all_outputs]
set_output_delay -min $port_output_min -clock clk -reference_pin $port_reference [all_outputs]

# Resets and req are asynchronous and pass through synchronizers at the input
set_false_path -from $async_inputs
