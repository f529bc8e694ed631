#!/usr/bin/env bash
# Equivalence of a netlist and its RTL
set -uo pipefail

if [[ $# -ne 5 ]]; then
  echo "usage: equiv.sh TOP FILE_LIST SYNTH_FOLDER NETLIST WORK_FOLDER" >&2
  exit 2
fi
top=$1
file_list=$(realpath "$2")
synth_dir=$(realpath "$3")
netlist=$(realpath "$4")
work=$5
wall=${EQCHECK_WALL:-1800}
threads=${EQCHECK_THREADS:-3}
control_rule=${EQCHECK_CONTROL_RULE:-on}

# Check the inputs
for path in "$file_list" "$netlist" "$synth_dir/stages/ladder.txt"; do
  if [[ ! -f $path ]]; then
    echo "equiv: $path is missing"
    exit 1
  fi
done
if [[ -z ${SYNTH_LIBS:-} ]]; then
  echo "equiv: SYNTH_LIBS is empty"
  exit 1
fi

# Copy the inputs one folder below the working folder, since the checker refuses links
# and inputs in the folder it runs in
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -rL "$synth_dir/stages" "$work/in/stages"
cd "$work" || exit 1

# Write the reference
echo "equiv: reference of $top from $file_list"
if ! gatesyn ref --top "$top" --ignore-assertions -o in/ref.v --findings in/findings.txt \
  -F "$file_list" > ref.log 2>&1; then
  tail -n 20 ref.log
  echo "equiv: the reference could not be written, log in $work/ref.log"
  exit 1
fi
if grep -q '^stop' in/findings.txt; then
  grep '^stop' in/findings.txt
  echo "equiv: the reference was stopped"
  exit 1
fi
grep -E '^(x|z|undriven|latch|full_case|parallel_case|timing) ' in/findings.txt | sed -e 's/^/eqcheck: finding: /'

# Write the job
libraries=$(printf "'%s', " $SYNTH_LIBS)
cat > job.yaml <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libraries%, }]
mode: replace
golden_x: free
coarse_cells: true
controls: plain
control_rule: $control_rule
clock: ['clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: $wall
threads: $threads
JOB

# Prove, and pass on exit status 0 alone
echo "equiv: proving $netlist against the reference, control rule $control_rule, at most $wall s"
start=$SECONDS
timeout --kill-after=30 $((wall + 300)) ${EQCHECK:-eqcheck} --config job.yaml > run.log 2>&1
status=$?
if [[ $status -eq 124 || $status -eq 137 ]]; then
  echo "equiv: no answer within $((wall + 300)) s, the checker was stopped" >> run.log
fi
verdict=$(grep -m 1 'Verdict:' run.log | sed -e 's/^.*Verdict: //')
echo "equiv: exit status $status after $((SECONDS - start)) s: ${verdict:-no verdict in the log}"
if [[ $status -ne 0 ]]; then
  tail -n 20 run.log
  echo "equiv: FAILED, log in $work/run.log"
  exit 1
fi
echo "equiv: $top passed"
