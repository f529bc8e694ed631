#!/usr/bin/env bash
# Line, branch and cover-point coverage under Verilator
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
test_list=${TEST_LIST:-$root/dv/tests.list}
coverage_list=${COVERAGE_LIST:-$root/dv/coverage/coverage.list}
build=${COVERAGE_BUILD:-$root/build/coverage}
jobs=${JOBS:-$(nproc)}
build_jobs=${BUILD_JOBS:-2}
test_timeout=${TEST_TIMEOUT:-900}
waivers=$root/dv/tb/cq_tb.vlt
python=${PYTHON:-python3}

source "$root/dv/scripts/job_slots.sh"

for tool in verilator verilator_coverage "$python"; do
  if ! command -v "$tool" > /dev/null; then
    echo "coverage: $tool is not installed"
    exit 1
  fi
done

# Read the coverage list. Its first word on each line is a test name, so the registry itself
# can stand in for it to run every test.
declare -a names=()
declare -A listed=()
if [[ ! -f $coverage_list ]]; then
  echo "coverage: the coverage list $coverage_list is missing"
  exit 1
fi
while read -r name _; do
  [[ -z $name ]] && continue
  if [[ -n ${listed[$name]+set} ]]; then
    echo "coverage: $name is listed twice in ${coverage_list#"$root"/}"
    exit 1
  fi
  listed[$name]=1
  names+=("$name")
done < <(sed -e 's/#.*$//' "$coverage_list")
if [[ ${#names[@]} -eq 0 ]]; then
  echo "coverage: ${coverage_list#"$root"/} lists no test"
  exit 1
fi

# Find each listed test in the registry and group the tests by build
declare -a groups=()
declare -A lines=() group_of=() group_list=() group_top=() registered=()
while read -r name file_list top seed rest; do
  [[ -z $name || -z ${listed[$name]+set} ]] && continue
  if [[ -z $top || -z $seed ]]; then
    echo "coverage: the line of $name in ${test_list#"$root"/} names no usable file list, top and seed"
    exit 1
  fi
  group=$top
  for part in ${file_list//,/ }; do
    if [[ ! -f $root/$part ]]; then
      echo "coverage: the line of $name in ${test_list#"$root"/} names $part, which does not exist"
      exit 1
    fi
    group+=__$(basename "$part" .f)
  done
  registered[$name]=1
  lines[$name]="$seed ${rest:-}"
  if [[ -z ${group_list[$group]+set} ]]; then
    group_list[$group]=$file_list
    group_top[$group]=$top
  fi
  group_of[$name]=$group
done < <(sed -e 's/#.*$//' "$test_list")
missing=0
for name in "${names[@]}"; do
  if [[ -z ${registered[$name]+set} ]]; then
    echo "coverage: $name of ${coverage_list#"$root"/} is not in ${test_list#"$root"/}"
    missing=1
  fi
done
[[ $missing -eq 0 ]] || exit 1

# Order the builds as their first tests in the coverage list
for name in "${names[@]}"; do
  [[ " ${groups[*]} " == *" ${group_of[$name]} "* ]] || groups+=("${group_of[$name]}")
done

rm -rf "$build"
mkdir -p "$build"
started=$SECONDS
echo "coverage: ${#names[@]} tests of ${coverage_list#"$root"/} in ${#groups[@]} builds, $jobs tests at a time, in ${build#"$root"/}/"

# Build one binary per file list and top. The class code of the testbenches takes many
# minutes to compile with optimization and runs only a few times slower without it, so the
# generated code is compiled at -O0.
build_group() {
  local group=$1 dir=$build/build/$1 part
  local -a files=()
  mkdir -p "$dir"
  for part in ${group_list[$group]//,/ }; do files+=(-F "$root/$part"); done
  verilator --binary --timing --assert --coverage-line --coverage-user \
    --build-jobs "$build_jobs" -MAKEFLAGS OPT_FAST=-O0 --top-module "${group_top[$group]}" --Mdir "$dir/obj" -o sim \
    "$waivers" "${files[@]}" > "$dir/build.log" 2>&1
}

declare -A built=()
build_failed=0

# Run one test from its group's binary
run_one() {
  local name=$1 dir=$build/test/$1 seed plusargs_text
  local -a plusargs
  read -r seed plusargs_text <<< "${lines[$name]}"
  read -r -a plusargs <<< "${plusargs_text:-}"
  mkdir -p "$dir"
  ln -s "$root/dv" "$dir/dv"
  if [[ -z ${built[${group_of[$name]}]+set} ]]; then
    echo "FAIL build failed" > "$dir/verdict"
    return
  fi
  local start=$SECONDS
  (cd "$dir" && timeout --kill-after=10 "$test_timeout" "$build/build/${group_of[$name]}/obj/sim" \
    "+verilator+seed+$seed" "+verilator+coverage+file+$dir/coverage.dat" "${plusargs[@]}") \
    > "$dir/sim.log" 2>&1
  local status=$? verdict
  if [[ $status -eq 124 || $status -eq 137 ]]; then
    verdict="FAIL timed out after $test_timeout s"
  elif [[ $status -ne 0 ]]; then
    verdict="FAIL exit status $status"
  elif grep -q 'TEST FAILED' "$dir/sim.log"; then
    verdict="FAIL testbench printed TEST FAILED"
  elif ! grep -q 'TEST PASSED' "$dir/sim.log"; then
    verdict="FAIL no TEST PASSED line"
  elif [[ ! -s $dir/coverage.dat ]]; then
    verdict="FAIL no coverage data written"
  else
    verdict=PASS
  fi
  echo "$verdict ($((SECONDS - start)) s)" > "$dir/verdict"
}

# Run the tests and collect their data
declare -i done_count=0 failed=0
declare -a data_files=() failing=()
report_one() {
  local name=$1 verdict
  verdict=$(cat "$build/test/$name/verdict" 2> /dev/null || echo "FAIL no verdict written")
  done_count+=1
  if [[ $verdict == PASS* ]]; then
    data_files+=("$build/test/$name/coverage.dat")
  else
    failed+=1
    failing+=("$name")
  fi
  printf 'coverage: [%d/%d] %-28s %s\n' "$done_count" "${#names[@]}" "$name" "$verdict"
}

# Queue each group's tests as soon as its binary is ready, and start them ahead of the builds
# still waiting, so that the longest test follows its build at once
declare -A build_pids=() test_pids=()
declare -a builds=("${groups[@]}") queue=()
while true; do
  while [[ $((${#builds[@]} + ${#queue[@]})) -gt 0 ]] && slot_take $((${#build_pids[@]} + ${#test_pids[@]})); do
    if [[ ${#queue[@]} -gt 0 ]]; then
      run_one "${queue[0]}" &
      test_pids[$!]=${queue[0]}
      queue=("${queue[@]:1}")
    else
      group=${builds[0]}
      builds=("${builds[@]:1}")
      echo "coverage: build ${group_top[$group]} from ${group_list[$group]}"
      build_group "$group" &
      build_pids[$!]=$group
    fi
  done
  [[ $((${#build_pids[@]} + ${#test_pids[@]})) -eq 0 ]] && break
  slots_wait $((${#builds[@]} + ${#queue[@]} > 0)) "${!build_pids[@]}" "${!test_pids[@]}"
  status=$?
  [[ -n $finished ]] || continue
  if [[ -n ${build_pids[$finished]+set} ]]; then
    group=${build_pids[$finished]}
    unset "build_pids[$finished]"
    if [[ $status -eq 0 ]]; then
      built[$group]=1
      echo "coverage: built $group ($((SECONDS - started)) s)"
    else
      build_failed=1
      tail -n 20 "$build/build/$group/build.log"
      echo "coverage: build of $group FAILED, log in ${build#"$root"/}/build/$group/build.log"
    fi
    for name in "${names[@]}"; do
      [[ ${group_of[$name]} == "$group" ]] && queue+=("$name")
    done
  elif [[ -n ${test_pids[$finished]+set} ]]; then
    report_one "${test_pids[$finished]}"
    unset "test_pids[$finished]"
  fi
  slots_return $((${#build_pids[@]} + ${#test_pids[@]}))
done
[[ ${#failing[@]} -gt 0 ]] && echo "coverage: failing under Verilator: ${failing[*]}"
if [[ ${#data_files[@]} -eq 0 ]]; then
  echo "coverage: no test wrote coverage data"
  exit 1
fi

# Merge the data and write the line and branch report
echo "coverage: merge ${#data_files[@]} data files ($((SECONDS - started)) s)"
if ! verilator_coverage --write "$build/merged.dat" "${data_files[@]}" > "$build/merge.log" 2>&1 ||
  ! verilator_coverage --write-info "$build/merged.info" "$build/merged.dat" >> "$build/merge.log" 2>&1; then
  cat "$build/merge.log"
  echo "coverage: merge FAILED"
  exit 1
fi

# Check the figures and the cover points
report_status=0
"$python" "$root/dv/scripts/coverage_report.py" --root "$root" --info "$build/merged.info" \
  --data "$build/merged.dat" --exclusions "$root/dv/coverage/exclusions.tsv" \
  --plan "$root/doc/verification.rst" --summary "$build/summary.txt" || report_status=$?

echo "coverage: done in $((SECONDS - started)) s, summary in ${build#"$root"/}/summary.txt"
[[ $build_failed -eq 0 && $failed -eq 0 && $report_status -eq 0 ]]
