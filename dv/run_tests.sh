#!/usr/bin/env bash
# Regression runner
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
test_list=${TEST_LIST:-$root/dv/tests.list}
known_list=$root/dv/known_issues.list
build=${TEST_BUILD:-$root/build/test}
jobs=${JOBS:-$(nproc)}
test_timeout=${TEST_TIMEOUT:-900}
share_builds=${SHARE_BUILDS:-1}
label=${TEST_LABEL:-test}
selection=${1:-}

source "$root/dv/scripts/job_slots.sh"

if [[ -z ${SIM_TEST:-} ]]; then
  echo "$label: SIM_TEST is not set, so no test can run"
  exit 1
fi

# Read the registry
declare -a names=()
declare -A lines=()
if [[ -f $test_list ]]; then
  while read -r name rest; do
    [[ -z $name || $name == \#* ]] && continue
    if [[ -n ${lines[$name]+set} ]]; then
      echo "$label: $name is listed twice in $test_list"
      exit 1
    fi
    names+=("$name")
    lines[$name]=$rest
  done < <(sed -e 's/#.*$//' "$test_list")
fi
if [[ ${#names[@]} -eq 0 ]]; then
  echo "$label: $test_list is missing or lists no test"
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
      echo "$label: $name is not in $test_list"
      exit 1
    fi
    chosen+=("$name")
  done
else
  chosen=("${names[@]}")
fi
if [[ ${#chosen[@]} -eq 0 ]]; then
  echo "$label: no test selected"
  exit 1
fi

# Group the chosen tests by file lists and top
group_file() {
  local text=${1//\//_}
  text=${text//,/__}
  echo "${text// /__}.f"
}

declare -A group_of=() group_size=()
for name in "${chosen[@]}"; do
  read -r file_list top _ <<< "${lines[$name]}"
  group_of[$name]="$file_list $top"
  group_size[${group_of[$name]}]=$((${group_size[${group_of[$name]}]:-0} + 1))
done

shared() {
  [[ $share_builds -eq 1 && ${group_size[$1]} -gt 1 ]]
}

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

  # Share the simulator's build among the tests of one group, which all name its list file
  local cache="" files=$dir/files.f
  if shared "${group_of[$name]}"; then
    files=$cache_dir/$(group_file "${group_of[$name]}")
    cache=${files%.f}
  fi

  local start=$SECONDS
  (cd "$dir" && SIM_CACHE=$cache timeout --kill-after=10 "$test_timeout" \
    $SIM_TEST "$files" "$top" "$seed" "${plusargs[@]}") > "$log" 2>&1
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
  printf '%s: [%d/%d] %-32s %s%s\n' "$label" "$done_count" "${#chosen[@]}" "$name" "$verdict" "$tag"
}

mkdir -p "$build"
echo "$label: running ${#chosen[@]} tests, $jobs at a time, logs in ${build#"$root"/}/"

# Write one list file and one cache folder per shared group. The simulator keys its cache on
# the path of the list file, so every test of a group must name the same file.
cache_dir=$build/.sim-cache
groups_shared=0
for group in "${!group_size[@]}"; do
  shared "$group" || continue
  groups_shared=$((groups_shared + 1))
  list=$cache_dir/$(group_file "$group")
  mkdir -p "${list%.f}"
  read -r file_list _ <<< "$group"
  for part in ${file_list//,/ }; do
    echo "-F $root/$part"
  done > "$list"
done
if [[ $groups_shared -gt 0 ]]; then
  echo "$label: $groups_shared sets of file lists serve more than one test, and each is built once by its first test"
fi

# Hold the other tests of a shared group until its first test has stored the image in the
# group's cache, or has ended. Tests that started beside it would each build the same image
# again. A failed build is not remembered, so every test of its group still runs and fails on
# its own.
declare -A group_state=() job_names=() builders=()
declare -a pending=("${chosen[@]}")

start_ready() {
  local -a later=()
  local name group full=0
  for name in "${pending[@]}"; do
    group=${group_of[$name]}
    if ((full)) || { shared "$group" && [[ ${group_state[$group]:-} == building ]]; } ||
      ! slot_take ${#job_names[@]}; then
      full=1
      later+=("$name")
      continue
    fi
    if shared "$group" && [[ -z ${group_state[$group]:-} ]]; then
      group_state[$group]=building
      echo "$label: start $name, which builds for the ${group_size[$group]} tests of its file lists"
      run_one "$name" &
      builders[$!]=$group
    else
      echo "$label: start $name"
      run_one "$name" &
    fi
    job_names[$!]=$name
  done
  pending=("${later[@]}")
}

while [[ ${#pending[@]} -gt 0 || ${#job_names[@]} -gt 0 ]]; do
  for pid in "${!builders[@]}"; do
    list=$cache_dir/$(group_file "${builders[$pid]}")
    if $SIM_TEST --built "${list%.f}"; then
      group_state[${builders[$pid]}]=built
      unset "builders[$pid]"
    fi
  done
  start_ready
  slots_wait $((${#pending[@]} > 0)) "${!job_names[@]}"
  [[ -n $finished ]] || continue
  report_one "${job_names[$finished]}"
  unset "job_names[$finished]"
  slots_return ${#job_names[@]}
  if [[ -n ${builders[$finished]+set} ]]; then
    group_state[${builders[$finished]}]=built
    unset "builders[$finished]"
  fi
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
echo "$label: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
