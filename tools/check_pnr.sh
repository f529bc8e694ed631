#!/usr/bin/env bash
# Check the layout reports of the stock flow
set -euo pipefail

if [[ $# -ne 2 ]]; then
  echo "usage: check_pnr.sh WORK_FOLDER DESIGN_NICKNAME" >&2
  exit 2
fi

tools=$(cd "$(dirname "$0")" && pwd)
work=$1
design=$2
reports=$work/reports/asap7/$design/base
logs=$work/logs/asap7/$design/base
results=$work/results/asap7/$design/base

# Count wiring faults in the final database
final_log=$reports/6_final_check.log
echo "pnr: checking the wiring of $results/6_final.odb"
if [[ -s $results/6_final.odb ]]; then
  cat > "$reports/6_final_check.tcl" <<'TCL'
# Wiring check
read_db $::env(CHECK_RESULTS)/6_final.odb
puts "wiring_faults [check_wiring]"
TCL
  CHECK_RESULTS=$results "${PNR_EXE:-laypnr}" -exit -no_splash "$reports/6_final_check.tcl" > "$final_log" 2>&1 || true
else
  : > "$final_log"
fi

# Read the reports and metrics
status=0
python3 - "$reports" "$logs" "$results" "$final_log" <<'PYTHON' || status=1
import json
import os
import re
import sys

reports, logs, results, final_log = sys.argv[1:5]
problems = []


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
print("pnr: report figures " + ("FAILED" if problems else "passed"))
sys.exit(1 if problems else 0)
PYTHON

# Check the port delays
"$tools/check_pnr_ports.sh" "$work" "$design" || status=1

if [[ $status -ne 0 ]]; then
  echo "pnr: reports FAILED"
  exit 1
fi
echo "pnr: reports passed"
