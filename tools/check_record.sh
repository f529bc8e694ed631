#!/usr/bin/env bash
# Check a synthesis run record
set -euo pipefail

record=$1
status=$2

if [[ ! -s $record ]]; then
  echo "FAIL: run record $record is missing or empty (exit status $status)"
  exit 1
fi

# Require a pass in both the record and the exit status
python3 - "$record" "$status" <<'EOF'
import json
import sys

path, status = sys.argv[1], int(sys.argv[2])
with open(path) as handle:
    record = json.load(handle)

end = record.get("end")
code = record.get("exit_code")
failed = [check["name"] for check in record.get("checks", []) if check.get("state") == "fail"]
reasons = [f'{reason.get("code", "")} {reason.get("detail", "")}' for reason in record.get("reasons", [])]

if end == "pass" and code == 0 and status == 0 and not failed:
    print(f"PASS: {record.get('step')} ({record.get('claim', '')})")
    sys.exit(0)

print(f"FAIL: end={end} exit_code={code} status={status} failed checks={failed}")
for reason in reasons:
    print(f"  {reason}")
sys.exit(1)
EOF
