#!/usr/bin/env bash
# Check the port delays of a finished layout
set -euo pipefail

if [[ $# -ne 2 ]]; then
  echo "usage: check_pnr_ports.sh WORK_FOLDER DESIGN_NICKNAME" >&2
  exit 2
fi

tools=$(cd "$(dirname "$0")" && pwd)
work=$1
design=$2
reports=$work/reports/asap7/$design/base
logs=$work/logs/asap7/$design/base
results=$work/results/asap7/$design/base
query_log=$reports/6_port_check.log
port_report=$reports/6_port_delays.rpt

# Query the port delays in the final database. The libraries of each corner are those that
# the final report step read, as its log gives them, and the constraints and parasitics are
# the ones that the flow wrote beside the database.
rm -f "$port_report"
echo "pnr: checking the port delays of $results/6_final.odb"
if [[ -s $results/6_final.odb ]]; then
  CHECK_RESULTS=$results CHECK_REPORT_LOG=$logs/6_report.log CHECK_PORT_REPORT=$port_report \
    "${PNR_EXE:-laypnr}" -exit -no_splash "$tools/check_pnr_ports.tcl" > "$query_log" 2>&1 || true
else
  : > "$query_log"
fi

# Read the query's report
python3 "$tools/check_pnr_ports.py" "$port_report" "$query_log"
