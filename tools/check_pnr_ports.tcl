# Port delay query
set results $::env(CHECK_RESULTS)
set report_log $::env(CHECK_REPORT_LOG)
set port_report $::env(CHECK_PORT_REPORT)

# Read the libraries of each corner as the final report step did
set corners {}
set libraries {}
set log [open $report_log]
foreach line [split [read $log] "\n"] {
  if {[regexp {^read_liberty -corner (\S+) (\S+)$} $line -> corner library]} {
    if {$corner ni $corners} {
      lappend corners $corner
    }
    lappend libraries $corner $library
  }
}
close $log
if {[llength $corners] == 0} {
  error "$report_log names no library of a corner"
}
define_corners {*}$corners
foreach {corner library} $libraries {
  read_liberty -corner $corner $library
}

# Load the final database, constraints and wires
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef

set report [open $port_report w]
puts $report "port_scenes $corners"

# Find the reference register as the constraints choose it: the first register of the
# reset synchronizer, or the register whose name sorts first in a design without one
set reference {}
set first {}
set first_name {}
set chosen first
set synchronizer [expr {[llength [get_nets -quiet rst_n_sync]] > 0}]
foreach pin [all_registers -clock_pins] {
  set name [get_full_name $pin]
  if {[string match {u_reset_sync.sync_q?0?*} $name]} {
    set reference $pin
    set chosen synchronizer
    break
  }
  if {[string match {u_reset_sync.*} $name]} {
    set synchronizer 1
  }
  if {$first_name eq {} || [string compare $name $first_name] < 0} {
    set first $pin
    set first_name $name
  }
}
if {[llength $reference] == 0} {
  if {$synchronizer} {
    error "the reset synchronizer has no register u_reset_sync.sync_q\[0\]"
  }
  set reference $first
}
if {[llength $reference] == 0} {
  error "the design has no register"
}
set reference_name [get_full_name $reference]
puts $report "port_reference $reference_name $chosen"

# Read the arrivals of one pin by clock edge, in ps, as "edge min_rise max_rise min_fall max_fall"
proc pin_arrivals {scene pin} {
  sta::with_output_to_variable text {
    report_arrival -scene $scene -digits 3 $pin
  }
  set arrivals {}
  foreach line [split [string trim $text] "\n"] {
    set line [string trim $line]
    if {$line eq {}} {
      continue
    }
    if {[regexp {^\((\S+ [v^])\) r (\S+):(\S+) f (\S+):(\S+)$} $line -> edge min_rise max_rise min_fall max_fall]} {
      lappend arrivals [list $edge $min_rise $max_rise $min_fall $max_fall]
    } elseif {[regexp {^r (\S+):(\S+) f (\S+):(\S+)$} $line -> min_rise max_rise min_fall max_fall]} {
      lappend arrivals [list unclocked $min_rise $max_rise $min_fall $max_fall]
    } else {
      lappend arrivals [list unparsed [string map {{ } _} $line]]
    }
  }
  return $arrivals
}

proc difference {arrival base} {
  if {![string is double -strict $arrival]} {
    return none
  }
  return [format %.3f [expr {$arrival - $base}]]
}

# Give the clock arrival at the reference register at each corner
set clock_edge {}
foreach scene $corners {
  set found 0
  foreach arrival [pin_arrivals $scene $reference] {
    lassign $arrival edge min_rise max_rise
    if {[string match {* ^} $edge] && [string is double -strict $min_rise] && [string is double -strict $max_rise]} {
      set clock_edge $edge
      set early($scene) $min_rise
      set late($scene) $max_rise
      puts $report "port_reference_arrival $scene $min_rise $max_rise"
      set found 1
    }
  }
  if {!$found} {
    error "no rising clock arrival at $reference_name at corner $scene"
  }
}

# Count every port by kind
set supplies 0
foreach port [get_ports *] {
  if {[get_property $port direction] in {power ground}} {
    incr supplies
  }
}
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
set clocks [expr {[llength [all_inputs]] - [llength $inputs]}]
puts $report "port_count [llength [get_ports *]] $supplies $clocks [llength $inputs] [llength $outputs]"

# Name the register whose clock launches the worst path from an input, as the timer's
# report gives it at the end of the source clock path
proc input_reference {port scene min_max} {
  sta::with_output_to_variable text {
    report_checks -from $port -path_delay $min_max -scenes $scene -format json
  }
  if {[string first {"startpoint"} $text] < 0} {
    return no_path
  }

  # A delay counted from the clock port launches with no source clock path
  set first [string first {"source_clock_path"} $text]
  set last [string first {"source_path"} $text]
  if {$first < 0 || $last < $first} {
    return clock_port
  }
  set pins [regexp -all -inline {"pin": "([^"]*)"} [string range $text $first $last]]
  if {[llength $pins] == 0} {
    return clock_port
  }
  return [lindex $pins end]
}

# Take each input's delay as its arrival less the clock arrival at the reference register,
# early for the minimum and late for the maximum
foreach port $inputs {
  set name [get_full_name $port]
  set timed [expr {[get_property $port slack_min] ne "INF" || [get_property $port slack_max] ne "INF"}]
  foreach scene $corners {
    set delays {none none none none}
    foreach arrival [pin_arrivals $scene $port] {
      lassign $arrival edge min_rise max_rise min_fall max_fall
      if {$edge eq $clock_edge} {
        set delays [list [difference $min_rise $early($scene)] [difference $min_fall $early($scene)] \
          [difference $max_rise $late($scene)] [difference $max_fall $late($scene)]]
      } else {
        puts $report "port_input_other $scene $name [join $arrival { }]"
      }
    }
    set references {none none}
    if {$timed} {
      set references [list [input_reference $port $scene min] [input_reference $port $scene max]]
    }
    puts $report "port_input $scene $name $timed [join $delays { }] [join $references { }]"
  }
}

# Read each output's delay from its timing check, with the register that the check counts from
proc output_check {port scene min_max} {
  set ends [find_timing_paths -to $port -path_delay $min_max -scenes $scene]
  if {[llength $ends] == 0} {
    return {none none}
  }
  set end [lindex $ends 0]
  if {![$end is_output_delay]} {
    return {none not_output_delay}
  }
  set margin [sta::time_sta_ui [$end margin]]
  set delay [format %.3f [expr {$min_max eq "min" ? -$margin : $margin}]]
  set clock_path [$end target_clk_path]
  if {$clock_path eq "NULL" || $clock_path eq {}} {
    return [list $delay clock_port]
  }
  return [list $delay [get_full_name [$clock_path pin]]]
}

foreach port $outputs {
  set name [get_full_name $port]
  foreach scene $corners {
    set arrived 0
    foreach arrival [pin_arrivals $scene $port] {
      if {[lindex $arrival 0] eq "unparsed"} {
        puts $report "port_output_other $scene $name [join $arrival { }]"
      } elseif {[lsearch -regexp [lrange $arrival 1 end] {^-?[0-9.]+$}] >= 0} {
        set arrived 1
      }
    }
    puts $report "port_output $scene $name $arrived [join [output_check $port $scene min] { }] [join [output_check $port $scene max] { }]"
  }
}

# Read the driving cell of each input as the flow wrote it into the constraints
set handle [open $results/6_final.sdc]
foreach line [split [read $handle] "\n"] {
  if {![string match {set_driving_cell *} $line]} {
    continue
  }
  if {[regexp -- {-lib_cell (\S+) .*-pin \{?([^ \}]+)\}? .*\[get_ports \{([^\}]+)\}\]$} $line -> cell pin names]
      || [regexp -- {-lib_cell (\S+) .*-pin \{?([^ \}]+)\}? .*\[get_ports ([^ \{\}]+)\]$} $line -> cell pin names]} {
    foreach name $names {
      puts $report "port_drive $name $cell $pin"
    }
  } else {
    puts $report "port_drive_line [string map {{ } _} $line]"
  }
}
close $handle

# Name the cells on a port net, which are the port buffers of the layout
proc port_cells {port direction} {
  set cells {}
  foreach pin [get_pins -quiet -of_objects [get_nets -quiet [get_full_name $port]]] {
    if {[get_property $pin direction] eq $direction} {
      lappend cells [get_property [get_cells -of_objects $pin] ref_name]
    }
  }
  return [expr {[llength $cells] > 0 ? [join [lsort $cells] ,] : "none"}]
}

# Give the load outside each output in fF, and the cells and slews at the ports
foreach port $outputs {
  set load [expr {[sta::port_ext_pin_cap $port max] + [sta::port_ext_wire_cap $port max]}]
  puts $report "port_load [get_full_name $port] [format %.3f [sta::capacitance_sta_ui $load]]"
  puts $report "port_cell output [get_full_name $port] [port_cells $port output]"
}
foreach port $inputs {
  puts $report "port_cell input [get_full_name $port] [port_cells $port input]"
  puts $report "port_slew [get_full_name $port] [format %.3f [get_property $port slew_max]]"
}

# Ask the timer's own constraint check for ports without a delay
sta::with_output_to_variable text {
  check_setup -verbose -no_input_delay -no_output_delay
}
set kind {}
foreach line [split $text "\n"] {
  if {[string trim $line] eq {}} {
    continue
  }
  if {[regexp {There (?:are|is) ([0-9]+) (input|output) ports? missing} $line -> count kind]} {
    puts $report "port_setup_count $kind $count"
  } elseif {$kind ne {} && [regexp {^\s+(\S+)$} $line -> name]} {
    puts $report "port_setup_missing $kind $name"
  } else {
    puts $report "port_setup_line [string map {{ } _} [string trim $line]]"
  }
}
puts $report "port_end"
close $report
