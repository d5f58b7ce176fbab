# Full-size synthesis of zt_cluster

lassign $argv out_dir file_list sdc_file threads
set libraries [lrange $argv 4 end]

# Read the file list, skipping comments and blank lines
proc read_file_list {path} {
  set files {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    set text [string trim [regsub {//.*$} $line ""]]
    if {$text ne ""} {
      lappend files $text
    }
  }
  close $handle
  return $files
}

# Standard cells first, because the first library sets the units
foreach library $libraries {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Apply build parameters given as NAME=VALUE words in ZT_PARAMS
set parameter_options {}
if {[info exists ::env(ZT_PARAMS)]} {
  foreach word $::env(ZT_PARAMS) {
    lappend parameter_options -parameter $word
  }
}

# Keep the units that ZT_KEEP names as modules with the ports of the text, each built in
# place with the times of the whole design
if {[info exists ::env(ZT_KEEP)] && $::env(ZT_KEEP) ne ""} {
  set_keep_hierarchy -in_place {*}$::env(ZT_KEEP)
  puts "synth: keeping the modules $::env(ZT_KEEP)"
}

read_rtl -top zt_cluster {*}$parameter_options {*}[read_file_list $file_list]
set_design_rules -same_polarity -no_loops
set_thread_count $threads
read_sdc $sdc_file

# Write the inner stages for the equivalence checker when ZT_STAGES names a folder
set stage_options {}
if {[info exists ::env(ZT_STAGES)] && $::env(ZT_STAGES) ne ""} {
  lappend stage_options -stages $::env(ZT_STAGES)
}

# Take the effort from ZT_EFFORT, high unless set
set effort high
if {[info exists ::env(ZT_EFFORT)] && $::env(ZT_EFFORT) ne ""} {
  set effort $::env(ZT_EFFORT)
}

# Take the draw from ZT_SEED, 0 unless set
set seed 0
if {[info exists ::env(ZT_SEED)] && $::env(ZT_SEED) ne ""} {
  set seed $::env(ZT_SEED)
}

puts "synth: building zt_cluster ($parameter_options) on $threads threads at effort $effort, seed $seed"
synthesize -effort $effort -seed $seed {*}$stage_options

puts "synth: reports"
report_design_area
report_cell_usage
report_memories
report_wns
report_tns
report_worst_slack -max
report_checks -path_count 20 -format end
report_checks -path_count 2000 -format end -slack_max 0
report_checks -path_count 5
report_check_types -violators

write_netlist $out_dir/zt_cluster.v
puts "synth: netlist written to $out_dir/zt_cluster.v"
