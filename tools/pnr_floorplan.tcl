# Floorplan hook for laypnr

# Keep the ports of the kept modules from the first step on, so that the routed netlist keeps
# the units' borders of the text. The option is stored in the design for the later steps.
set_opt_config -keep_module_ports 1 -keep_logic 1
puts "pnr: module ports kept"

# Then the project's own floorplan hook
source $::env(ZT_ROOT)/syn/floorplan.tcl
