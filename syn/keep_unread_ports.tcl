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
      lappend zt_queue $zt_net
    }
    break
  }
}
# Keep also each live net that feeds an input bit which the module behind it never reads. Later
# steps that buffer such a net can leave that input on a wire of its own without a source, and
# the net may be driven from inside a sibling module, which the search below follows.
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
    if { $zt_net ne "" && ![$zt_net isDoNotTouch] } {
      $zt_net setDoNotTouch 1
      lappend zt_kept "[$zt_mod_inst getName] [$zt_port getName]"
    }
  }
}

zt_walk_back
puts "zt: [llength $zt_kept] bits at unit borders that nothing reads keep their drivers"
foreach zt_line [lsort -dictionary $zt_kept] {
  puts "zt: unread $zt_line"
}
