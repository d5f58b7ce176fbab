# Sign-off figures by corner

set zt_report [file join $::env(REPORTS_DIR) 6_zt_signoff.rpt]
set zt_handle [open $zt_report w]

# Write the worst setup and hold slack of each corner
puts $zt_handle "section slack"
foreach zt_corner $::env(CORNERS) {
  set zt_setup [worst_slack -max -corner $zt_corner]
  set zt_hold [worst_slack -min -corner $zt_corner]
  set zt_setup_tns [total_negative_slack -max -corner $zt_corner]
  set zt_hold_tns [total_negative_slack -min -corner $zt_corner]
  puts $zt_handle [format "corner %s setup_ws %.2f setup_tns %.2f hold_ws %.2f hold_tns %.2f" \
    $zt_corner $zt_setup $zt_setup_tns $zt_hold $zt_hold_tns]
}
puts $zt_handle "end slack"

# Count the signal nets that have no wire
set zt_block [ord::get_db_block]
set zt_nets 0
set zt_unrouted {}
foreach zt_net [$zt_block getNets] {
  if { [$zt_net getSigType] in {POWER GROUND} } {
    continue
  }
  set zt_pins [expr { [llength [$zt_net getITerms]] + [llength [$zt_net getBTerms]] }]
  if { $zt_pins < 2 } {
    continue
  }
  incr zt_nets
  if { [$zt_net getWire] eq "NULL" } {
    lappend zt_unrouted [$zt_net getName]
  }
}
puts $zt_handle "section routing"
puts $zt_handle "signal_nets $zt_nets"
puts $zt_handle "unrouted_nets [llength $zt_unrouted]"
foreach zt_name [lrange $zt_unrouted 0 19] {
  puts $zt_handle "unrouted $zt_name"
}
puts $zt_handle "end routing"

# Count cells and area, leaving out fillers, decaps and taps
set zt_dbu [$zt_block getDbUnitsPerMicron]
set zt_cells 0
set zt_macros 0
set zt_area 0.0
foreach zt_inst [$zt_block getInsts] {
  set zt_master [$zt_inst getMaster]
  if { [$zt_master getType] in {CORE_SPACER CORE_WELLTAP} } {
    continue
  }
  if { [$zt_master getType] eq "BLOCK" } {
    incr zt_macros
  } else {
    incr zt_cells
  }
  set zt_area [expr { $zt_area + double([$zt_master getWidth]) * [$zt_master getHeight] / $zt_dbu / $zt_dbu }]
}
set zt_core [$zt_block getCoreArea]
set zt_core_area [expr { double([$zt_core dx]) * [$zt_core dy] / $zt_dbu / $zt_dbu }]
puts $zt_handle "section area"
puts $zt_handle "cells $zt_cells"
puts $zt_handle "macros $zt_macros"
puts $zt_handle [format "area_um2 %.1f" $zt_area]
puts $zt_handle [format "core_um2 %.1f" $zt_core_area]
puts $zt_handle [format "utilization_pct %.1f" [expr { 100.0 * $zt_area / $zt_core_area }]]
puts $zt_handle "end area"
close $zt_handle

# Append the worst path of each corner for the reader
foreach zt_corner $::env(CORNERS) {
  report_checks -path_delay max -corner $zt_corner -format full_clock_expanded >> $zt_report
  report_checks -path_delay min -corner $zt_corner -format full_clock_expanded >> $zt_report
}
puts "zt: sign-off figures written to $zt_report"
