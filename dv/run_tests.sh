#!/usr/bin/env bash
# Regression runner
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
test_list=${TEST_LIST:-$root/dv/tests.list}
known_list=$root/dv/known_issues.list
build=${TEST_BUILD:-$root/build/test}
jobs=${JOBS:-$(nproc)}
test_timeout=${TEST_TIMEOUT:-900}
selection=${1:-}

if [[ -z ${SIM_TEST:-} ]]; then
  echo "test: SIM_TEST is not set, so no test can run"
  exit 1
fi

# Read the registry
declare -a names=()
declare -A lines=()
if [[ -f $test_list ]]; then
  while read -r name rest; do
    [[ -z $name || $name == \#* ]] && continue
    if [[ -n ${lines[$name]+set} ]]; then
      echo "test: $name is listed twice in $test_list"
      exit 1
    fi
    names+=("$name")
    lines[$name]=$rest
  done < <(sed -e 's/#.*$//' "$test_list")
fi
if [[ ${#names[@]} -eq 0 ]]; then
  echo "test: $test_list is missing or lists no test"
  exit 1
fi

# Read the known issues
declare -A known=()
if [[ -f $known_list ]]; then
  while read -r name _; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=1
  done < "$known_list"
fi

# Pick the subset
declare -a chosen=()
if [[ -n $selection ]]; then
  IFS=',' read -r -a wanted <<< "$selection"
  for name in "${wanted[@]}"; do
    [[ -z $name ]] && continue
    if [[ -z ${lines[$name]+set} ]]; then
      echo "test: $name is not in $test_list"
      exit 1
    fi
    chosen+=("$name")
  done
else
  chosen=("${names[@]}")
fi
if [[ ${#chosen[@]} -eq 0 ]]; then
  echo "test: no test selected"
  exit 1
fi

# Run one test in its own folder and write its verdict
run_one() {
  local name=$1
  local dir=$build/$name
  local file_list top seed plusargs_text
  local -a plusargs
  read -r file_list top seed plusargs_text <<< "${lines[$name]}"
  read -r -a plusargs <<< "${plusargs_text:-}"

  rm -rf "$dir"
  mkdir -p "$dir"
  local log=$dir/sim.log
  local verdict

  if [[ -z $file_list || -z $top || -z $seed ]]; then
    echo "FAIL registry line needs a file list, a top and a seed" > "$dir/verdict"
    return
  fi

  # Join the comma-separated file lists into one
  local part
  : > "$dir/files.f"
  for part in ${file_list//,/ }; do
    if [[ ! -f $root/$part ]]; then
      echo "FAIL file list $part not found" > "$dir/verdict"
      return
    fi
    echo "-F $root/$part" >> "$dir/files.f"
  done

  # Link dv/ so that input paths relative to the repository root still resolve
  ln -s "$root/dv" "$dir/dv"

  local start=$SECONDS
  (cd "$dir" && timeout --kill-after=10 "$test_timeout" \
    $SIM_TEST "$dir/files.f" "$top" "$seed" "${plusargs[@]}") > "$log" 2>&1
  local status=$?
  local elapsed=$((SECONDS - start))

  if [[ $status -eq 124 || $status -eq 137 ]]; then
    verdict="FAIL timed out after ${test_timeout} s"
  elif [[ $status -ne 0 ]]; then
    verdict="FAIL exit status $status"
  elif grep -q 'TEST FAILED' "$log"; then
    verdict="FAIL testbench printed TEST FAILED"
  elif ! grep -q 'TEST PASSED' "$log"; then
    verdict="FAIL no TEST PASSED line"
  else
    verdict="PASS"
  fi
  echo "$verdict (${elapsed} s)" > "$dir/verdict"
}

# Report one finished test
declare -i done_count=0 passed=0 failed=0
declare -a known_failing=() known_passing=() failing=()
report_one() {
  local name=$1
  local verdict
  verdict=$(cat "$build/$name/verdict" 2>/dev/null || echo "FAIL no verdict written")
  done_count+=1
  local tag=""
  if [[ $verdict == PASS* ]]; then
    passed+=1
    [[ -n ${known[$name]+set} ]] && known_passing+=("$name") && tag=" (listed as a known issue)"
  elif [[ -n ${known[$name]+set} ]]; then
    known_failing+=("$name")
    tag=" (known issue)"
  else
    failed+=1
    failing+=("$name")
  fi
  printf 'test: [%d/%d] %-32s %s%s\n' "$done_count" "${#chosen[@]}" "$name" "$verdict" "$tag"
}

mkdir -p "$build"
echo "test: running ${#chosen[@]} tests, $jobs at a time, logs in ${build#"$root"/}/"

# Run the tests with at most $jobs at once
declare -A job_names=()
for name in "${chosen[@]}"; do
  while [[ ${#job_names[@]} -ge $jobs ]]; do
    wait -n -p finished
    report_one "${job_names[$finished]}"
    unset "job_names[$finished]"
  done
  echo "test: start $name"
  run_one "$name" &
  job_names[$!]=$name
done
while [[ ${#job_names[@]} -gt 0 ]]; do
  wait -n -p finished
  report_one "${job_names[$finished]}"
  unset "job_names[$finished]"
done

# Summarize
if [[ ${#failing[@]} -gt 0 ]]; then
  echo "failing: $(IFS=,; echo "${failing[*]}" | sed 's/,/, /g')"
fi
if [[ ${#known_passing[@]} -gt 0 ]]; then
  echo "known issues passing now, so dv/known_issues.list can be trimmed: $(IFS=,; echo "${known_passing[*]}" | sed 's/,/, /g')"
fi
if [[ ${#known_failing[@]} -gt 0 ]]; then
  echo "known issues: ${#known_failing[@]} failing as listed: $(IFS=,; echo "${known_failing[*]}" | sed 's/,/, /g')"
fi
echo "test: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
