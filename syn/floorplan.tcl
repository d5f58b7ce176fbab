# Floorplan hook

source $::env(ZT_ROOT)/syn/data_pins_only.tcl
source $::env(ZT_ROOT)/syn/keep_unread_ports.tcl
