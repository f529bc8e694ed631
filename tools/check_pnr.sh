#!/usr/bin/env bash
# Check the layout reports of the stock flow
set -euo pipefail

reports=$1
logs=$2
results=${reports/\/reports\//\/results\/}

python3 - "$reports" "$logs" "$results" <<'EOF'
import json
import os
import sys

reports, logs, results = sys.argv[1:4]
problems = []

def load(path):
    if not os.path.isfile(path):
        problems.append(f"missing {path}")
        return {}
    with open(path) as handle:
        return json.load(handle)

# Require the report sections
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

# Require the metrics and their limits
route = load(os.path.join(logs, "5_2_route.json"))
final = load(os.path.join(logs, "6_report.json"))
limits = [
    (route, "detailedroute__route__drc_errors", lambda value: value == 0, "no router DRC violation"),
    (route, "detailedroute__antenna__violating__nets", lambda value: value == 0, "no antenna violation"),
    (final, "finish__timing__setup__ws", lambda value: value >= 0, "no negative setup slack"),
    (final, "finish__timing__hold__ws", lambda value: value >= 0, "no negative hold slack"),
    (final, "finish__timing__setup__tns", lambda value: value == 0, "no setup TNS"),
    (final, "finish__timing__hold__tns", lambda value: value == 0, "no hold TNS"),
]
for metrics, key, test, meaning in limits:
    if key not in metrics:
        if metrics:
            problems.append(f"metric {key} is missing")
        continue
    value = metrics[key]
    status = "ok" if test(value) else "FAIL"
    print(f"pnr: {key} = {value} ({meaning}) {status}")
    if status != "ok":
        problems.append(f"{key} = {value}, expected {meaning}")

# Require the final layout
gds = os.path.join(results, "6_final.gds")
if not os.path.isfile(gds) or os.path.getsize(gds) == 0:
    problems.append(f"missing {gds}")

for problem in problems:
    print(f"pnr: {problem}")
print("pnr: reports " + ("FAILED" if problems else "passed"))
sys.exit(1 if problems else 0)
EOF
