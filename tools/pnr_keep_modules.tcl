# Kept units for the router

# Load the driver search shared with the final report step
source [file join [file dirname [info script]] pnr_net_driver.tcl]

# Keep the ports of the kept units through every step. The setting is stored in the design,
# so it is made once, before the netlist is first written to the database.
set_opt_config -keep_module_ports 1

# Find the logic that no port reads, also through other units and loops of registers. The
# floorplan's dead-logic pass would take it out and leave unit outputs undriven in the
# written netlist, which the equivalence checker refuses, so it is kept as it is.
set block [ord::get_db_block]
set queue {}
foreach net [$block getNets] {
  if {![$net isSpecial] && [llength [$net getBTerms]] > 0} {
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]} {
        lappend queue [$iterm getInst]
      }
    }
  }
}

# Walk back from the ports to every cell that they read, one level at a time. Each net is
# searched for its drivers once only, because the clock and reset nets reach some 170,000
# registers in the shipped build and a search per load made the walk run for hours.
set live [dict create]
set searched [dict create]
while {[llength $queue] > 0} {
  set next {}
  foreach inst $queue {
    set id [$inst getId]
    if {[dict exists $live $id]} {
      continue
    }
    dict set live $id 1
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if {![$iterm isInputSignal] || $net eq "NULL" || [$net isSpecial]} {
        continue
      }
      set net_id [$net getId]
      if {[dict exists $searched $net_id]} {
        continue
      }
      dict set searched $net_id 1
      foreach driver [$net getITerms] {
        if {[$driver isOutputSignal] && ![dict exists $live [[$driver getInst] getId]]} {
          lappend next [$driver getInst]
        }
      }
    }
  }
  set queue $next
}
puts "Found [dict size $live] cells that the ports read"

# Keep the cells with outputs that no port reads
set kept 0
foreach inst [$block getInsts] {
  if {[dict exists $live [$inst getId]]} {
    continue
  }
  foreach iterm [$inst getITerms] {
    if {[$iterm isOutputSignal]} {
      $inst setDoNotTouch 1
      incr kept
      break
    }
  }
}
puts "Kept $kept cells whose outputs no port reads"

# Tell whether logic inside a unit reads one of its input bits
proc port_is_read {moditerm} {
  set net [$moditerm getChildModNet]
  if {$net eq "NULL"} {
    return 0
  }
  foreach iterm [$net getITerms] {
    if {[$iterm isInputSignal]} {
      return 1
    }
  }
  set port [$moditerm getChildModBTerm]
  foreach modbterm [$net getModBTerms] {
    if {$modbterm ne $port} {
      return 1
    }
  }
  foreach inner [$net getModITerms] {
    if {[[$inner getChildModBTerm] getIoType] eq "INPUT" && [port_is_read $inner]} {
      return 1
    }
  }
  return 0
}

# Name the driver of a module net, and the drivers before it through buffers and pairs of
# inverters, because the steps may take out a buffer or an inverter pair of synthesis and leave
# its unread loads on a net of their own. A point behind an odd number of inverters carries the
# inverse and is passed over.
proc net_sources {net} {
  set sources {}
  set inverted 0
  set driver [net_driver $net]
  for {set step 0} {$driver ne {} && $step < 16} {incr step} {
    lassign $driver kind pin
    if {$kind eq "unit"} {
      if {!$inverted} {
        lappend sources unit [[$pin getParent] getHierarchicalName] [$pin getName]
      }
      break
    }
    if {$kind eq "port"} {
      if {!$inverted} {
        lappend sources port [$pin getName] {}
      }
      break
    }

    # Record the cell
    set inst [$pin getInst]
    set master [[$inst getMaster] getName]
    if {!$inverted} {
      lappend sources cell [$inst getName] [[$pin getMTerm] getName]
    }
    if {![regexp {^(BUF|HB|INV)} $master]} {
      break
    }
    if {[string match INV* $master]} {
      set inverted [expr {!$inverted}]
    }

    # Step back to the driver of its input. A net between two cells of one module may have no
    # module net, and then the driver is found on the flat net.
    set driver {}
    foreach input [$inst getITerms] {
      if {![$input isInputSignal]} {
        continue
      }
      if {[$input getModNet] ne "NULL"} {
        set driver [net_driver [$input getModNet]]
      } elseif {[$input getNet] ne "NULL"} {
        foreach iterm [[$input getNet] getITerms] {
          if {[$iterm isOutputSignal] && [[$iterm getInst] getModule] eq [$inst getModule]} {
            set driver [list cell $iterm]
          }
        }
      }
    }
  }
  return $sources
}

# Record each unit input that nothing inside its unit reads, with its drivers. Such an
# input has no pin on the flat net, so when a step buffers or unbuffers the net and moves
# the loads to another net, the input stays on the old net without a driver, and no
# LPN-0191 names it. pnr_mend_ports.tcl reconnects it before the netlist is written.
set records {}
foreach modinst [$block getModInsts] {
  foreach moditerm [$modinst getModITerms] {
    set net [$moditerm getModNet]
    if {$net eq "NULL" || [[$moditerm getChildModBTerm] getIoType] ne "INPUT"} {
      continue
    }
    if {[port_is_read $moditerm]} {
      continue
    }
    set driver [net_sources $net]
    if {[llength $driver] > 0} {
      lappend records [list [$modinst getHierarchicalName] [$moditerm getName] {*}$driver]
    }
  }
}
set property [odb::dbStringProperty_find $block cq_unread_ports]
if {$property eq "NULL"} {
  odb::dbStringProperty_create $block cq_unread_ports $records
} else {
  $property setValue $records
}
puts "Recorded [llength $records] unit inputs that nothing inside their unit reads"
