# Keep unread bits at unit borders

# Mark the nets that reach an output of the top, a macro or a kept net, walking back through
# the cells
set zt_block [ord::get_db_block]
array unset zt_live
set zt_queue {}
foreach zt_bterm [$zt_block getBTerms] {
  set zt_net [$zt_bterm getNet]
  if { $zt_net ne "NULL" && [$zt_bterm getIoType] ne "INPUT" } {
    lappend zt_queue $zt_net
  }
}
foreach zt_inst [$zt_block getInsts] {
  if { [[$zt_inst getMaster] getType] eq "BLOCK" || [$zt_inst isDoNotTouch] } {
    foreach zt_iterm [$zt_inst getITerms] {
      if { [$zt_iterm isInputSignal] && [$zt_iterm getNet] ne "NULL" } {
        lappend zt_queue [$zt_iterm getNet]
      }
    }
  }
}
foreach zt_net [$zt_block getNets] {
  if { [$zt_net isDoNotTouch] } {
    lappend zt_queue $zt_net
  }
}
# Walk back through the cells from the queued nets, marking them in the named array, up to the
# live nets
proc zt_walk_back { mark } {
  upvar zt_queue queue zt_live live $mark marked
  while { [llength $queue] > 0 } {
    set next {}
    foreach net $queue {
      if { [info exists live($net)] || [info exists marked($net)] } {
        continue
      }
      set marked($net) 1
      foreach iterm [$net getITerms] {
        if { ![$iterm isOutputSignal] } {
          continue
        }
        foreach input [[$iterm getInst] getITerms] {
          if { [$input isInputSignal] && [$input getNet] ne "NULL" } {
            lappend next [$input getNet]
          }
        }
      }
    }
    set queue $next
  }
}
zt_walk_back zt_live

# Find the nets that are not marked and cross the border of a kept module. The removal of dead
# logic would take the driver of each, and a unit output bit that no unit reads, or a bit that a
# parent sends to a unit that does not read it, would be left without a source.
set zt_dead {}
foreach zt_net [$zt_block getNets] {
  if { [info exists zt_live($zt_net)] } {
    continue
  }
  foreach zt_iterm [$zt_net getITerms] {
    if { ![$zt_iterm isOutputSignal] } {
      continue
    }
    set zt_mod_net [$zt_iterm getModNet]
    if { $zt_mod_net eq "NULL" || $zt_mod_net eq "" } {
      continue
    }
    if { [llength [$zt_mod_net getModBTerms]] > 0 || [llength [$zt_mod_net getModITerms]] > 0 } {
      lappend zt_dead [list $zt_net "[[$zt_mod_net getParent] getName] [$zt_mod_net getName]"]
    }
    break
  }
}

# Rank them: first those that feed none of the others, then those that feed no register, then
# the rest
array unset zt_feeds
set zt_queue {}
set zt_registers {}
foreach zt_candidate $zt_dead {
  set zt_register 0
  foreach zt_iterm [[lindex $zt_candidate 0] getITerms] {
    if { [$zt_iterm isInputSignal] && [[[$zt_iterm getInst] getMaster] isSequential] } {
      set zt_register 1
    }
    if { [$zt_iterm isOutputSignal] } {
      foreach zt_input [[$zt_iterm getInst] getITerms] {
        if { [$zt_input isInputSignal] && [$zt_input getNet] ne "NULL" } {
          lappend zt_queue [$zt_input getNet]
        }
      }
    }
  }
  lappend zt_registers $zt_register
}
zt_walk_back zt_feeds
set zt_order {}
foreach zt_candidate $zt_dead zt_register $zt_registers {
  set zt_rank [expr { [info exists zt_feeds([lindex $zt_candidate 0])] ? 1 + $zt_register : 0 }]
  lappend zt_order [list $zt_rank $zt_register {*}$zt_candidate]
}

# Keep whole, in that order, each net that no kept net needs yet, and mark its cone. The removal
# of dead logic keeps the cone of a kept net, so the nets in it need no mark of their own and stay
# open to hold repair, which needs them where they feed a register.
set zt_kept {}
set zt_whole_registers 0
foreach zt_entry [lsort -integer -index 0 $zt_order] {
  lassign $zt_entry zt_rank zt_register zt_net zt_bit_name
  if { [info exists zt_live($zt_net)] } {
    continue
  }
  $zt_net setDoNotTouch 1
  lappend zt_kept $zt_bit_name
  incr zt_whole_registers $zt_register
  set zt_queue [list $zt_net]
  zt_walk_back zt_live
}

# Follow a module input down to a cell that reads it
proc zt_read_inside { mod_net } {
  foreach iterm [$mod_net getITerms] {
    if { [$iterm isInputSignal] } {
      return 1
    }
  }
  foreach mod_bterm [$mod_net getModBTerms] {
    if { [$mod_bterm getIoType] ne "INPUT" } {
      return 1
    }
  }
  foreach mod_iterm [$mod_net getModITerms] {
    set inner [[$mod_iterm getChildModBTerm] getModNet]
    if { $inner ne "NULL" && [zt_read_inside $inner] } {
      return 1
    }
  }
  return 0
}

# Find the flat net of a module net at a cell pin on it or below it, which may be the driver
# inside a sibling module
proc zt_flat_net { mod_net } {
  foreach iterm [$mod_net getITerms] {
    if { [$iterm getNet] ne "NULL" } {
      return [$iterm getNet]
    }
  }
  foreach mod_iterm [$mod_net getModITerms] {
    set inner [[$mod_iterm getChildModBTerm] getModNet]
    if { $inner ne "NULL" } {
      set net [zt_flat_net $inner]
      if { $net ne "" } {
        return $net
      }
    }
  }
  return ""
}

# Pick the smallest buffer that the flow may use
proc zt_smallest_buffer {} {
  set best {}
  foreach cell [get_lib_cells */*] {
    if { ![get_property $cell is_buffer] } {
      continue
    }
    set name [get_name $cell]
    foreach pattern $::env(DONT_USE_CELLS) {
      if { [string match $pattern $name] } {
        set name ""
      }
    }
    set area [get_property $cell area]
    if { $name eq "" || ([llength $best] > 0 && $area >= [lindex $best 1]) } {
      continue
    }
    set best [list $name $area]
    foreach direction {input output} {
      foreach pin [get_lib_pins -of_objects $cell] {
        if { [get_property $pin direction] eq $direction } {
          lappend best [get_name $pin]
        }
      }
    }
  }
  return $best
}

# Give each input bit that the module behind it never reads a buffer of its own inside that
# module, on the port's net, and keep only the buffer and its open output net. Keeping the source
# net whole instead would close it to hold repair and buffering at its other loads, and with no
# load behind the port a later step that splits the source net could leave the port without a
# source. The bits are all found and named before the first buffer goes in, because a change to
# the netlist makes the next look-up of a module port's name slow.
set zt_unread {}
foreach zt_mod_inst [$zt_block getModInsts] {
  foreach zt_mod_iterm [$zt_mod_inst getModITerms] {
    set zt_port [$zt_mod_iterm getChildModBTerm]
    if { [$zt_port getIoType] ne "INPUT" || [$zt_mod_iterm getModNet] eq "NULL" } {
      continue
    }
    set zt_inner [$zt_port getModNet]
    if { $zt_inner ne "NULL" && [zt_read_inside $zt_inner] } {
      continue
    }
    set zt_net [zt_flat_net [$zt_mod_iterm getModNet]]
    if { $zt_net eq "" || [$zt_net isDoNotTouch] } {
      continue
    }
    if { $zt_inner eq "NULL" } {
      error "zt: [$zt_mod_iterm getHierarchicalName] has no net inside its module to buffer"
    }
    lappend zt_unread [list $zt_mod_inst "[$zt_mod_inst getName] [$zt_port getName]" $zt_inner $zt_net]
  }
}

# Hang a buffer on the port's net inside each module
lassign [zt_smallest_buffer] zt_buffer zt_area zt_buffer_in zt_buffer_out
if { $zt_buffer_out eq "" } {
  error "zt: the libraries have no usable buffer"
}
set zt_master [[ord::get_db] findMaster $zt_buffer]
set zt_buffers 0
foreach zt_bit $zt_unread {
  lassign $zt_bit zt_mod_inst zt_bit_name zt_inner zt_net
  incr zt_buffers
  set zt_name "[$zt_mod_inst getHierarchicalName]/zt_unread_$zt_buffers"
  set zt_inst [odb::dbInst_create $zt_block $zt_master $zt_name 0 [$zt_mod_inst getMaster]]
  set zt_stub [odb::dbNet_create $zt_block "${zt_name}_net"]
  set zt_input [$zt_inst findITerm $zt_buffer_in]
  $zt_input connect $zt_net
  $zt_input connect $zt_inner
  [$zt_inst findITerm $zt_buffer_out] connect $zt_stub
  $zt_inst setDoNotTouch 1
  $zt_stub setDoNotTouch 1
  lappend zt_kept "$zt_bit_name buffer $zt_name"
}

# Report the kept bits
puts "zt: [llength $zt_kept] bits at unit borders that nothing reads keep their drivers,\
  $zt_buffers of them through a buffer of their own"
puts "zt: [expr { [llength $zt_kept] - $zt_buffers }] nets kept whole, $zt_whole_registers of them\
  feeding a register"
foreach zt_line [lsort -dictionary $zt_kept] {
  puts "zt: unread $zt_line"
}
