# Unread unit inputs before the final netlist

# Load the driver search shared with the netlist step
source [file join [file dirname [info script]] pnr_net_driver.tcl]

# Read the record of the netlist step
set block [ord::get_db_block]
set property [odb::dbStringProperty_find $block cq_unread_ports]
if {$property eq "NULL"} {
  error "the design holds no record of unread unit inputs, so pnr_keep_modules.tcl did not run"
}

# Index the unit instances by path
set units [dict create]
foreach modinst [$block getModInsts] {
  dict set units [$modinst getHierarchicalName] $modinst
}

# Find the unread inputs that lost their driver. When a step buffers a net or takes out a
# buffer or an inverter pair of synthesis, the loads move to another net, but an input that
# nothing inside its unit reads stays on the old net, which is left without a driver. Such an
# input has no pin on a flat net, so reconnecting it changes no cell, wire or timing, only the
# module connections of the written netlist.
set orphans {}
foreach record [$property getValue] {
  lassign $record unit port
  set net [[[dict get $units $unit] findModITerm $port] getModNet]
  if {$net eq "NULL" || [net_driver $net] eq {}} {
    lappend orphans $record
  }
}
puts "Reconnecting [llength $orphans] unread unit inputs that lost their driver"

# Name the net of the first recorded driver that is still there, in the scope of the unit.
# An output of another unit may be there with no net at all, where the steps found no load
# for it outside its unit and cut it off, and then its pin is named instead.
proc driver_of {block units record} {
  set unit [lindex $record 0]
  foreach {kind source pin} [lrange $record 2 end] {
    set modnet "NULL"
    set flat_net "NULL"
    if {$kind eq "cell"} {
      set inst [$block findInst $source]
      if {$inst eq "NULL" || [$inst findITerm $pin] eq "NULL"} {
        continue
      }
      set modnet [[$inst findITerm $pin] getModNet]
      set flat_net [[$inst findITerm $pin] getNet]
    } elseif {$kind eq "unit"} {
      set modnet [[[dict get $units $source] findModITerm $pin] getModNet]
      if {$modnet eq "NULL"} {
        return [list pin "$source/$pin"]
      }
    } elseif {[[[dict get $units $unit] getParent] isTop]} {
      set modnet [[$block findBTerm $source] getModNet]
      set flat_net [[$block findBTerm $source] getNet]
    } else {
      set modnet [[[[dict get $units $unit] getParent] findModBTerm $source] getModNet]
    }
    if {$modnet ne "NULL"} {
      return [list net [$modnet getHierarchicalName]]
    }
    if {$flat_net ne "NULL"} {
      return [list net [$flat_net getName]]
    }
  }
  return {}
}

# Reconnect them, the input to its driver's net, or a cut-off output and the input to a new
# net of the parent. connect_pin took about 1.5 s a pin on the shipped build, so the count
# is printed as it goes.
set mended 0
set fresh 0
set lost {}
foreach record $orphans {
  lassign $record unit port
  set moditerm [[dict get $units $unit] findModITerm $port]
  lassign [driver_of $block $units $record] kind name
  if {$kind eq "net"} {
    set status [catch {connect_pin $name "$unit/$port"}]
  } elseif {$kind eq "pin"} {
    set parent [[dict get $units $unit] getParent]
    set scope [expr {[$parent isTop] ? "" : "[[$parent getModInst] getHierarchicalName]/"}]
    set status [catch {
      make_net "${scope}cq_mended_[incr fresh]"
      connect_pin "${scope}cq_mended_$fresh" $name
      connect_pin "${scope}cq_mended_$fresh" "$unit/$port"
    }]
  } else {
    set status 1
  }
  set net [$moditerm getModNet]
  if {$status != 0 || $net eq "NULL" || [net_driver $net] eq {}} {
    lappend lost "$unit/$port"
    continue
  }
  incr mended
  if {$mended % 50 == 0} {
    puts "Reconnected $mended of [llength $orphans]"
  }
}
puts "Reconnected $mended unread unit inputs to their drivers"

# Report every unit input left without a driver
foreach modinst [$block getModInsts] {
  foreach moditerm [$modinst getModITerms] {
    set net [$moditerm getModNet]
    if {$net ne "NULL" && [[$moditerm getChildModBTerm] getIoType] eq "INPUT"
        && [net_driver $net] eq {}} {
      lappend lost "[$modinst getHierarchicalName]/[$moditerm getName]"
    }
  }
}
foreach name [lsort -unique $lost] {
  puts "Unit input $name has no driver in the netlist"
}
puts "[llength [lsort -unique $lost]] unit inputs left without a driver"
