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
proc zt_walk_back {} {
  upvar zt_queue queue zt_live live
  while { [llength $queue] > 0 } {
    set next {}
    foreach net $queue {
      if { [info exists live($net)] } {
        continue
      }
      set live($net) 1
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
zt_walk_back

# Keep each net that is not marked and crosses the border of a kept module, so that the removal
# of dead logic leaves its driver. A unit output bit that no unit reads, or a bit that a parent
# sends to a unit that does not read it, would otherwise be left without a source in the module
# that holds it.
set zt_kept {}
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
      $zt_net setDoNotTouch 1
      lappend zt_kept "[[$zt_mod_net getParent] getName] [$zt_mod_net getName]"
    }
    break
  }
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
foreach zt_line [lsort -dictionary $zt_kept] {
  puts "zt: unread $zt_line"
}
