# Layout sign-off figures

set signoff_path $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_path w]
puts "Writing $signoff_path"

# Time each corner on its own
foreach corner $::env(CORNERS) {
  puts $signoff [format "setup_slack %s %.2f" $corner [worst_slack -max -corner $corner]]
  puts $signoff [format "hold_slack %s %.2f" $corner [worst_slack -min -corner $corner]]
}

# Give the routed clock latency range of the rising edge at each corner, which places the
# port budgets of the constraints against a neighbour's tree
foreach corner $::env(CORNERS) {
  set latency_path $::env(REPORTS_DIR)/6_clock_latency_$corner.rpt
  report_clock_latency -clock core_clk -corner $corner > $latency_path
  set latency_file [open $latency_path]
  set lines [split [read $latency_file] "\n"]
  close $latency_file
  set latency {}
  foreach line $lines {
    if {[regexp {^\s*([0-9.]+)\s+([0-9.]+)\s+latency$} $line -> earliest latest]} {
      set latency [format "clock_latency %s %.2f %.2f" $corner $earliest $latest]
      break
    }
  }
  if {$latency eq {}} {
    error "$latency_path gives no clock latency at corner $corner"
  }
  puts $signoff $latency
}

# Count signal nets with two or more pins and no wire in the routed database
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    if {$unrouted_nets <= 20} {
      puts "Unrouted net [$net getName]"
    }
  }
}
puts $signoff "signal_nets $signal_nets"
puts $signoff "unrouted_nets $unrouted_nets"

# Ask the router's own check as well
puts $signoff "design_is_routed [expr {[design_is_routed] ? 1 : 0}]"
close $signoff
