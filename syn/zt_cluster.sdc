# Zaragoza-TLB timing constraints (ASAP7, times in ps)

set clock_period 3125.0
set lookup_input_max [expr {0.15 * $clock_period}]
set port_input_max [expr {0.30 * $clock_period}]
set port_output_max [expr {0.30 * $clock_period}]
set port_input_min 20.0
set port_output_min -20.0

# Clock and port clock
create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_port -period $clock_period
set_clock_uncertainty -setup 50.0 [get_clocks {clk clk_port}]
set_clock_uncertainty -hold 20.0 [get_clocks {clk clk_port}]

# Port delays count from a port clock that is late by the block's own clock tree, 500 ps
# (490 to 515 ps at the registers in the last layout), because the flops outside sit on the
# same tree. The block's clock takes the same figure as its ideal latency until the tree is
# built, so synthesis and placement time the ports as from the clock itself, and the ports
# need no hold buffers after the tree. The port clock's latency is a source latency, because
# the layout drops a network latency on a virtual clock once the tree is built.
set tree_latency 500.0
set_clock_latency -source $tree_latency [get_clocks clk_port]
set_clock_latency $tree_latency [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set lookup_inputs [get_ports {lsu_dtlb_req* ifu_itlb_req* core_tlb_ctx*}]
set async_inputs [get_ports {rst_n core_rst_n* core_ret_rst_n* pctl_pwr_req*}]

# Port environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Inputs from flops of the core, the L2 cache, the PMP and the APB bridge
set_input_delay -max $port_input_max -clock clk_port $data_inputs
set_input_delay -min $port_input_min -clock clk_port $data_inputs

# The lookup ports launch from the LSU and IFU flops, which leaves most of the cycle to the CAM
set_input_delay -max $lookup_input_max -clock clk_port $lookup_inputs

# Outputs are driven from flops
set_output_delay -max $port_output_max -clock clk_port [all_outputs]
set_output_delay -min $port_output_min -clock clk_port [all_outputs]

# Resets and the power request are asynchronous and pass through synchronizers at the input
set_false_path -from $async_inputs
