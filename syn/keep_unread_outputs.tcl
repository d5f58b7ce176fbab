# Keep unit outputs that nothing reads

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

# Keep the net of each unit output bit that is not marked, so that the removal of dead logic
# leaves its driver
set zt_kept {}
foreach zt_module [$zt_block getModules] {
  foreach zt_port [$zt_module getModBTerms] {
    if { [$zt_port getIoType] ne "OUTPUT" || [$zt_port getModNet] eq "NULL" } {
      continue
    }
    set zt_net ""
    foreach zt_iterm [[$zt_port getModNet] getITerms] {
      if { [$zt_iterm getNet] ne "NULL" } {
        set zt_net [$zt_iterm getNet]
        break
      }
    }
    if { $zt_net eq "" || [info exists zt_live($zt_net)] } {
      continue
    }
    $zt_net setDoNotTouch 1
    lappend zt_kept "[$zt_module getName] [$zt_port getName]"
    lappend zt_queue $zt_net
  }
}
zt_walk_back
puts "zt: [llength $zt_kept] unit output bits that nothing reads keep their drivers"
foreach zt_line [lsort -dictionary $zt_kept] {
  puts "zt: unread $zt_line"
}
