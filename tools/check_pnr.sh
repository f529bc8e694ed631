#!/usr/bin/env bash
# Check the layout reports of the stock flow
set -euo pipefail

if [[ $# -ne 2 ]]; then
  echo "usage: check_pnr.sh WORK_FOLDER DESIGN_NICKNAME" >&2
  exit 2
fi

work=$1
design=$2
reports=$work/reports/asap7/$design/base
logs=$work/logs/asap7/$design/base
results=$work/results/asap7/$design/base

# Count wiring faults and query the port delays in the final database. The libraries of
# each corner are those that the final report step read, as its log gives them, and the
# constraints are the ones that the flow wrote beside the database.
final_log=$reports/6_final_check.log
port_report=$reports/6_port_delays.rpt
rm -f "$port_report"
echo "pnr: checking the wiring and the port delays of $results/6_final.odb"
if [[ -s $results/6_final.odb ]]; then
  cat > "$reports/6_final_check.tcl" <<'TCL'
# Wiring and port delay check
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

# Count wiring faults
read_db $results/6_final.odb
puts "wiring_faults [check_wiring]"

# Load the final constraints and wires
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
TCL
  CHECK_RESULTS=$results CHECK_REPORT_LOG=$logs/6_report.log CHECK_PORT_REPORT=$port_report \
    "${PNR_EXE:-laypnr}" -exit -no_splash "$reports/6_final_check.tcl" > "$final_log" 2>&1 || true
else
  : > "$final_log"
fi

python3 - "$reports" "$logs" "$results" "$final_log" "$port_report" <<'EOF'
import json
import os
import re
import sys

reports, logs, results, final_log, port_report = sys.argv[1:6]
problems = []
figures = []


def check(name, value, test, meaning):
    status = "ok" if test(value) else "FAIL"
    print(f"pnr: {name} = {value} ({meaning}) {status}")
    if status != "ok":
        problems.append(f"{name} = {value}, expected {meaning}")


def load_json(path):
    if not os.path.isfile(path):
        problems.append(f"missing {path}")
        return {}
    with open(path) as handle:
        return json.load(handle)


def metric(metrics, key):
    if key not in metrics:
        if metrics:
            problems.append(f"metric {key} is missing")
        return None
    return metrics[key]


# Read the sign-off report, where every line must parse
signoff_path = os.path.join(reports, "6_signoff.rpt")
slack = {}
latency = {}
nets = {}
if os.path.isfile(signoff_path):
    for number, line in enumerate(open(signoff_path), 1):
        text = line.strip()
        match = re.fullmatch(r"(setup|hold)_slack (\S+) (-?[0-9]+\.[0-9]+)", text)
        if match:
            slack[(match.group(1), match.group(2))] = float(match.group(3))
            continue
        match = re.fullmatch(r"clock_latency (\S+) ([0-9]+\.[0-9]+) ([0-9]+\.[0-9]+)", text)
        if match:
            latency[match.group(1)] = (float(match.group(2)), float(match.group(3)))
            continue
        match = re.fullmatch(r"(signal_nets|unrouted_nets|design_is_routed) ([0-9]+)", text)
        if match:
            nets[match.group(1)] = int(match.group(2))
            continue
        problems.append(f"{signoff_path}:{number}: unparsed line '{text}'")
else:
    problems.append(f"missing {signoff_path}")

# Require setup and hold at each corner on its own
for corner in ("WC", "BC"):
    for kind in ("setup", "hold"):
        if (kind, corner) in slack:
            check(f"{kind} slack {corner}", slack[(kind, corner)], lambda v: v >= 0,
                  "no negative slack, ps")
        elif os.path.isfile(signoff_path):
            problems.append(f"{signoff_path} gives no {kind} slack at corner {corner}")

# Give the routed clock latency at each corner
for corner in ("WC", "BC"):
    if corner in latency:
        earliest, latest = latency[corner]
        print(f"pnr: clock latency {corner} = {earliest:.2f} to {latest:.2f} ps (routed, rising edge)")
    elif os.path.isfile(signoff_path):
        problems.append(f"{signoff_path} gives no clock latency at corner {corner}")

# Require every net routed
if os.path.isfile(signoff_path):
    for key in ("signal_nets", "unrouted_nets", "design_is_routed"):
        if key not in nets:
            problems.append(f"{signoff_path} gives no {key}")
    if "signal_nets" in nets:
        check("signal nets", nets["signal_nets"], lambda v: v > 0, "some nets")
    if "unrouted_nets" in nets:
        check("unrouted nets", nets["unrouted_nets"], lambda v: v == 0, "none")
    if "design_is_routed" in nets:
        check("design routed", nets["design_is_routed"], lambda v: v == 1, "1")

# Count opens and other wiring faults
wiring = None
if os.path.isfile(final_log):
    for line in open(final_log):
        match = re.fullmatch(r"wiring_faults ([0-9]+)", line.strip())
        if match:
            wiring = int(match.group(1))
if wiring is None:
    problems.append(f"{final_log} gives no wiring fault count")
else:
    check("wiring faults (opens, dead ends)", wiring, lambda v: v == 0, "none")

# Read the port delays, where every line must parse
def port_names(names):
    buses = {}
    for name in names:
        match = re.fullmatch(r"(.*)\[([0-9]+)\]", name)
        base, index = (match.group(1), int(match.group(2))) if match else (name, None)
        buses.setdefault(base, set())
        if index is not None:
            buses[base].add(index)
    parts = []
    for base in sorted(buses):
        indices = sorted(buses[base])
        if not indices:
            parts.append(base)
            continue
        ranges = []
        start = previous = indices[0]
        for index in indices[1:] + [None]:
            if index is not None and index == previous + 1:
                previous = index
                continue
            ranges.append(str(start) if start == previous else f"{previous}:{start}")
            start = previous = index
        parts.append(f"{base}[{','.join(reversed(ranges))}]")
    return " ".join(parts)


value = r"(-?[0-9]+\.[0-9]+|none)"
port_scenes = []
reference = None
reference_arrival = {}
port_count = None
inputs = {}
outputs = {}
other_arrivals = []
setup_count = {}
setup_missing = {"input": [], "output": []}
port_ended = False
if os.path.isfile(port_report):
    for number, line in enumerate(open(port_report), 1):
        text = line.strip()
        if port_ended:
            problems.append(f"{port_report}:{number}: line after port_end '{text}'")
            continue
        match = re.fullmatch(r"port_scenes (.+)", text)
        if match:
            port_scenes = match.group(1).split()
            continue
        match = re.fullmatch(r"port_reference (\S+) (synchronizer|first)", text)
        if match:
            reference = (match.group(1), match.group(2))
            continue
        match = re.fullmatch(r"port_reference_arrival (\S+) (-?[0-9.]+) (-?[0-9.]+)", text)
        if match:
            reference_arrival[match.group(1)] = (float(match.group(2)), float(match.group(3)))
            continue
        match = re.fullmatch(r"port_count ([0-9]+) ([0-9]+) ([0-9]+) ([0-9]+) ([0-9]+)", text)
        if match:
            port_count = tuple(int(group) for group in match.groups())
            continue
        match = re.fullmatch(rf"port_input (\S+) (\S+) ([01]) {value} {value} {value} {value} (\S+) (\S+)", text)
        if match:
            delays = [None if group == "none" else float(group) for group in match.groups()[3:7]]
            inputs[(match.group(1), match.group(2))] = (match.group(3) == "1", delays, match.groups()[7:9])
            continue
        match = re.fullmatch(rf"port_output (\S+) (\S+) ([01]) {value} (\S+) {value} (\S+)", text)
        if match:
            scene, name, arrived, min_delay, min_reference, max_delay, max_reference = match.groups()
            outputs[(scene, name)] = (
                arrived == "1",
                None if min_delay == "none" else float(min_delay), min_reference,
                None if max_delay == "none" else float(max_delay), max_reference,
            )
            continue
        match = re.fullmatch(r"port_(input|output)_other (\S+) (\S+) (.+)", text)
        if match:
            other_arrivals.append(match.groups())
            continue
        match = re.fullmatch(r"port_setup_count (input|output) ([0-9]+)", text)
        if match:
            setup_count[match.group(1)] = int(match.group(2))
            continue
        match = re.fullmatch(r"port_setup_missing (input|output) (\S+)", text)
        if match:
            setup_missing[match.group(1)].append(match.group(2))
            continue
        if text == "port_end":
            port_ended = True
            continue
        problems.append(f"{port_report}:{number}: unparsed line '{text}'")
    if not port_ended:
        problems.append(f"{port_report} ends before port_end")
else:
    problems.append(f"missing {port_report}")
if not port_ended and os.path.isfile(final_log):
    problems += [f"{final_log}: {line.strip()}" for line in open(final_log)
                 if re.match(r"(\[ERROR|Error)", line)]

# Require the port section of each corner
if os.path.isfile(port_report):
    for corner in ("WC", "BC"):
        if corner not in port_scenes:
            problems.append(f"{port_report} gives no port delays at corner {corner}")
        elif corner not in reference_arrival:
            problems.append(f"{port_report} gives no clock arrival at the reference at corner {corner}")
    if reference is None:
        problems.append(f"{port_report} names no reference register")
    if port_count is None:
        problems.append(f"{port_report} gives no port count")

failures = {}


def port_failure(reason, name):
    failures.setdefault(reason, set()).add(name)


def spread(values):
    return f"{min(values):.3f} to {max(values):.3f} ps" if values else "none"


def same(first, second):
    return first is not None and second is not None and abs(first - second) <= 0.01


if reference is not None:
    chosen = "first register of the reset synchronizer" if reference[1] == "synchronizer" \
        else "register whose name sorts first"
    print(f"pnr: port delay reference = {reference[0]} ({chosen})")
for corner in port_scenes:
    if corner in reference_arrival:
        early, late = reference_arrival[corner]
        print(f"pnr: clock at the reference {corner} = {early:.3f} to {late:.3f} ps (early, late)")
if port_count is not None:
    total, supplies, clocks, input_count, output_count = port_count
    check("ports", total, lambda v: v == supplies + clocks + input_count + output_count,
          f"{supplies} supply, {clocks} clock, {input_count} inputs and {output_count} outputs")

# Require a minimum and a maximum delay from the reference on every input at each corner
untimed_inputs = set()
for corner in port_scenes:
    names = sorted(name for scene, name in inputs if scene == corner)
    minimum, maximum = [], []
    for name in names:
        timed, (min_rise, min_fall, max_rise, max_fall), counted_from = inputs[(corner, name)]
        if not timed:
            untimed_inputs.add(name)
        elif reference is not None:
            for kind, source in zip(("minimum", "maximum"), counted_from):
                if source == "no_path":
                    port_failure(f"inputs with a timed path but none for the {kind} delay", name)
                elif source != reference[0]:
                    source = "the clock port" if source == "clock_port" else source
                    port_failure(f"inputs whose {kind} delay counts from {source}", name)
        if min_rise is None or min_fall is None:
            port_failure("inputs without a minimum delay", name)
        elif not same(min_rise, min_fall):
            port_failure("inputs whose minimum delay differs by edge", name)
        else:
            minimum.append(min_rise)
        if max_rise is None or max_fall is None:
            port_failure("inputs without a maximum delay", name)
        elif not same(max_rise, max_fall):
            port_failure("inputs whose maximum delay differs by edge", name)
        else:
            maximum.append(max_rise)
        for other in port_scenes:
            if other != corner and (other, name) in inputs:
                other_delays = inputs[(other, name)][1]
                if (min_rise is not None and other_delays[0] is not None and not same(min_rise, other_delays[0])) \
                        or (max_rise is not None and other_delays[2] is not None and not same(max_rise, other_delays[2])):
                    port_failure("inputs whose delay from the reference differs by corner, "
                                 "so it counts from another register", name)
    check(f"inputs checked {corner}", len(names), lambda v: v > 0 and (port_count is None or v == port_count[3]),
          "every input but the clock")
    print(f"pnr: input delays {corner} = minimum {spread(minimum)}, maximum {spread(maximum)} from the reference")
    if "rst_n" in names:
        _, (min_rise, _, max_rise, _), _ = inputs[(corner, "rst_n")]
        if min_rise is not None and max_rise is not None:
            print(f"pnr: reset input rst_n {corner} = minimum {min_rise:.3f} ps, maximum {max_rise:.3f} ps "
                  "from the reference")

# Require a minimum and a maximum delay counted from the reference on every output with a
# timed path at each corner
untimed_outputs = set()
for corner in port_scenes:
    names = sorted(name for scene, name in outputs if scene == corner)
    minimum, maximum = [], []
    timed_count = 0
    for name in names:
        arrived, min_delay, min_reference, max_delay, max_reference = outputs[(corner, name)]
        if not arrived and min_delay is None and max_delay is None:
            untimed_outputs.add(name)
            continue
        timed_count += 1
        for kind, delay, counted_from, values in (("minimum", min_delay, min_reference, minimum),
                                                  ("maximum", max_delay, max_reference, maximum)):
            if delay is None:
                port_failure(f"outputs without a {kind} delay", name)
            elif reference is not None and counted_from != reference[0]:
                source = "the clock port" if counted_from == "clock_port" else counted_from
                port_failure(f"outputs whose {kind} delay counts from {source}", name)
            else:
                values.append(delay)
        for other in port_scenes:
            if other != corner and (other, name) in outputs:
                other_delays = outputs[(other, name)]
                if (min_delay is not None and other_delays[1] is not None and not same(min_delay, other_delays[1])) \
                        or (max_delay is not None and other_delays[3] is not None and not same(max_delay, other_delays[3])):
                    port_failure("outputs whose delay differs by corner", name)
    check(f"outputs checked {corner}", len(names), lambda v: v > 0 and (port_count is None or v == port_count[4]),
          "every output")
    print(f"pnr: output delays {corner} = minimum {spread(minimum)}, maximum {spread(maximum)} from the reference, "
          f"{timed_count} outputs with a timed path")

for kind, scene, name, arrival in other_arrivals:
    port_failure(f"{kind}s with an arrival from no clock or another edge ({arrival.split()[0]})", name)

# Count the ports with delays but no timed path
print(f"pnr: inputs with delays but no timed path = {len(untimed_inputs)}"
      + (f": {port_names(untimed_inputs)}" if untimed_inputs else ""))
print(f"pnr: outputs without an arrival (constant or undriven), whose delays the timer cannot show = "
      f"{len(untimed_outputs)}" + (f": {port_names(untimed_outputs)}" if untimed_outputs else ""))

# Require the same answer of the timer's own constraint check
if os.path.isfile(port_report) and port_ended:
    for kind in ("input", "output"):
        count = setup_count.get(kind, 0)
        names = setup_missing[kind]
        check(f"check_setup {kind}s missing a delay", count, lambda v: v == 0, "none")
        if count != len(names):
            problems.append(f"check_setup counts {count} {kind}s missing a delay but lists {len(names)}")
        for name in names:
            port_failure(f"{kind}s that check_setup finds missing a delay", name)

for reason in sorted(failures):
    problems.append(f"{reason} = {len(failures[reason])}: {port_names(failures[reason])}")

# Require no router DRC violation
route = load_json(os.path.join(logs, "5_2_route.json"))
for key, meaning in (
    ("detailedroute__route__drc_errors", "no router DRC violation"),
    ("detailedroute__antenna__violating__nets", "no antenna violation"),
):
    value = metric(route, key)
    if value is not None:
        check(key, value, lambda v: v == 0, meaning)
drc_report = os.path.join(reports, "5_route_drc.rpt")
if not os.path.isfile(drc_report):
    problems.append(f"missing {drc_report}")
else:
    lines = [line for line in open(drc_report) if line.strip()]
    markers = sum(1 for line in lines if re.match(r"\s*violation type", line))
    check("violations in 5_route_drc.rpt", markers, lambda v: v == 0, "none")
    if lines and not markers:
        problems.append(f"{drc_report} holds lines but no violation count")

# Require the totals over both corners and the final report sections
final = load_json(os.path.join(logs, "6_report.json"))
for key, test, meaning in (
    ("finish__timing__setup__ws", lambda v: v >= 0, "no negative setup slack"),
    ("finish__timing__hold__ws", lambda v: v >= 0, "no negative hold slack"),
    ("finish__timing__setup__tns", lambda v: v == 0, "no setup TNS"),
    ("finish__timing__hold__tns", lambda v: v == 0, "no hold TNS"),
):
    value = metric(final, key)
    if value is not None:
        check(key, value, test, meaning)
finish = os.path.join(reports, "6_finish.rpt")
sections = [
    "finish report_tns",
    "finish report_wns",
    "finish report_worst_slack",
    "finish report_checks -path_delay min",
    "finish report_checks -path_delay max",
]
if os.path.isfile(finish):
    text = open(finish).read()
    problems += [f"{finish} lacks the section '{name}'" for name in sections if name not in text]
else:
    problems.append(f"missing {finish}")

# Print the size of the layout
for key in ("finish__design__instance__count__stdcell", "finish__design__die__area",
            "finish__design__instance__utilization"):
    value = metric(final, key)
    if value is not None:
        print(f"pnr: {key} = {value}")

# Require the final layout
gds = os.path.join(results, "6_final.gds")
if not os.path.isfile(gds) or os.path.getsize(gds) == 0:
    problems.append(f"missing {gds}")

for problem in problems:
    print(f"pnr: {problem}")
print("pnr: reports " + ("FAILED" if problems else "passed"))
sys.exit(1 if problems else 0)
EOF
