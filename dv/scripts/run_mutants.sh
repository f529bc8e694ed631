#!/usr/bin/env bash
# Mutation test runner
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
build=${MUTANT_BUILD:-${BUILD:-$root/build}/mutants}
jobs=${MUTANT_JOBS:-3}
check_only=0
if [[ ${1:-} == --check ]]; then
  check_only=1
  shift
fi
units=("$@")

source "$root/dv/scripts/job_slots.sh"

if [[ ! -f $table ]]; then
  echo "mutants: $table is missing"
  exit 1
fi

# Read the table
declare -a ids=()
declare -A file=() unit=() old=() new=() test=() note=()
waived_count=0
while IFS=$'\t' read -r id path row_unit _class _operator old_text new_text row_test row_note; do
  [[ -z $id || $id == \#* || $id == id ]] && continue
  [[ ${row_note:-} == waived:* ]] && waived_count=$((waived_count + 1))
  # Take the rows of the named units and the rows named by id
  if [[ ${#units[@]} -gt 0 && " ${units[*]} " != *" $row_unit "* && " ${units[*]} " != *" $id "* ]]; then
    continue
  fi
  ids+=("$id")
  file[$id]=$path unit[$id]=$row_unit
  old[$id]=$old_text new[$id]=$new_text test[$id]=$row_test note[$id]=${row_note:-}
done < "$table"
if [[ ${#ids[@]} -eq 0 ]]; then
  echo "mutants: no row of ${table#"$root"/} matches the units or rows '${units[*]:-all}'"
  exit 1
fi
if [[ $waived_count -gt 2 ]]; then
  echo "mutants: $waived_count rows are waived, and at most two may be"
  exit 1
fi

# Count the lines of a file whose trimmed text is exactly the given text
count_text() {
  MUTANT_OLD=$2 awk '{ text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["MUTANT_OLD"] { count++ } END { print count + 0 }' "$1"
}

# Check that every row of the table still names exactly one line of its file
declare -i bad_rows=0
while IFS=$'\t' read -r id path _unit _class _operator old_text _rest; do
  [[ -z $id || $id == \#* || $id == id ]] && continue
  if [[ ! -f $root/$path ]]; then
    echo "mutants: row $id names $path, which is gone"
    bad_rows+=1
    continue
  fi
  found=$(count_text "$root/$path" "$old_text")
  if [[ $found -ne 1 ]]; then
    echo "mutants: row $id: its line occurs $found times in $path, and it must occur exactly once"
    bad_rows+=1
  fi
done < "$table"
if [[ $bad_rows -gt 0 ]]; then
  echo "mutants: $bad_rows rows of ${table#"$root"/} no longer name one line, so the table must be redrawn"
  exit 1
fi
echo "mutants: every row of ${table#"$root"/} names exactly one line of its file"
[[ $check_only -eq 1 ]] && exit 0

if [[ -z ${SIM_TEST:-} ]]; then
  echo "mutants: SIM_TEST is not set, so no mutant can run"
  exit 1
fi

rm -rf "$build"
mkdir -p "$build"
started=$SECONDS
echo "mutants: ${#ids[@]} rows of ${table#"$root"/} (units or rows: ${units[*]:-all}), $jobs at a time, in ${build#"$root"/}/"

# Take one snapshot, so that the baseline and every mutant see the same sources
base=$build/base
mkdir -p "$base"
cp -r "$root/rtl" "$root/dv" "$base/"

# Run every named test once on the unmutated snapshot
declare -A baseline_ok=() baseline_seconds=() baseline_marker=()
baseline_tests=$(for id in "${ids[@]}"; do echo "${test[$id]}"; done | sort -u | paste -sd, -)
echo "mutants: baseline run of $baseline_tests on the unmutated RTL"
TEST_BUILD=$build/baseline JOBS=$jobs TEST_TIMEOUT=${TEST_TIMEOUT:-900} \
  "$base/dv/run_tests.sh" "$baseline_tests" > "$build/baseline.log" 2>&1
sed -n 's/^test: \[/mutants: baseline [/p' "$build/baseline.log"
for name in ${baseline_tests//,/ }; do
  verdict=$(cat "$build/baseline/$name/verdict" 2> /dev/null || echo "FAIL not run")
  if [[ $verdict == PASS* ]]; then
    baseline_ok[$name]=1
    baseline_seconds[$name]=$(sed -n 's/^PASS (\([0-9]*\) s)$/\1/p' <<< "$verdict")
    baseline_marker[$name]=$(head -n 1 "$build/baseline/$name/sim.log")
  else
    baseline_ok[$name]=0
    baseline_marker[$name]=$verdict
  fi
done

# Copy the RTL and the testbench, then change the one line
apply_mutant() {
  local id=$1 copy=$2
  mkdir -p "$copy"
  cp -r "$base/rtl" "$base/dv" "$copy/"
  local target=$copy/${file[$id]}
  if [[ ! -f $target ]]; then
    echo "file ${file[$id]} is gone"
    return 1
  fi

  # Find the line by its text, which must occur exactly once
  local -a found
  mapfile -t found < <(MUTANT_OLD=${old[$id]} awk '{ text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["MUTANT_OLD"] { print NR }' "$target")
  local at=""
  if [[ ${#found[@]} -eq 1 ]]; then
    at=${found[0]}
  elif [[ ${#found[@]} -eq 0 ]]; then
    echo "line is gone from ${file[$id]}"
    return 1
  else
    echo "line is ambiguous in ${file[$id]} (lines ${found[*]})"
    return 1
  fi

  MUTANT_NEW=${new[$id]} awk -v at="$at" 'NR == at { match($0, /^[ \t]*/)
    $0 = substr($0, 1, RLENGTH) ENVIRON["MUTANT_NEW"] } { print }' "$target" > "$target.new"
  mv "$target.new" "$target"
  local changed
  changed=$(diff "$base/${file[$id]}" "$target" | grep -c '^>')
  if [[ $changed -ne 1 ]]; then
    echo "the change touches $changed lines"
    return 1
  fi
  echo "$at" > "$copy/line"
  return 0
}

# Prove a survivor equal to the unmutated RTL with its own proof file
prove_mutant() {
  local id=$1 copy=$2
  local proof=${MUTANT_PROOFS:-$root/dv/mutants}/$id.eqy
  if [[ ! -f $proof ]]; then
    echo "${proof#"$root"/} is missing" > "$copy/proof.log"
    return 1
  fi
  ln -s "$base/rtl" "$copy/gold"
  (cd "$copy" && TMPDIR=/tmp timeout "${MUTANT_PROOF_TIMEOUT:-1800}" eqy -j 1 -f "$proof" -d proof) \
    > "$copy/proof.log" 2>&1
}

# Run one mutant and write its outcome
run_mutant() {
  local id=$1
  local copy=$build/$id name=${test[$id]}
  local outcome detail
  mkdir -p "$copy"
  if [[ ${baseline_ok[$name]} -ne 1 ]]; then
    echo -e "not run\t$name does not pass on the unmutated RTL (${baseline_marker[$name]})" > "$copy/outcome"
    return
  fi
  if ! detail=$(apply_mutant "$id" "$copy" 2>&1); then
    echo -e "not run\t$detail" > "$copy/outcome"
    return
  fi

  # The baseline reused a shared build, and the floor of 120 s leaves room for the mutant's own
  local limit=${MUTANT_TIMEOUT:-$((baseline_seconds[$name] * 4 > 120 ? baseline_seconds[$name] * 4 : 120))}
  TEST_BUILD=$copy/test JOBS=1 TEST_TIMEOUT=$limit "$copy/dv/run_tests.sh" "$name" > "$copy/run.log" 2>&1
  local verdict log=$copy/test/$name/sim.log
  verdict=$(cat "$copy/test/$name/verdict" 2> /dev/null || echo "FAIL no verdict")
  if [[ $verdict == PASS* && ${note[$id]} == equivalent:* ]]; then
    outcome="survived, proved equivalent"
    if ! prove_mutant "$id" "$copy"; then
      outcome=survived
      verdict="$verdict, equivalence proof failed (log in ${copy#"$root"/}/proof.log)"
    fi
  elif [[ $verdict == PASS* ]]; then
    outcome=survived
  elif [[ $verdict == *"timed out"* ]]; then
    outcome="not run"
    verdict="wall-clock time-out after $limit s, which is no kill"
  elif ! grep -qxF -- "${baseline_marker[$name]}" "$log" 2> /dev/null; then
    outcome="not run"
    verdict="the test never started, so the mutant does not build (log in ${log#"$root"/})"
  else
    outcome=killed
  fi
  echo -e "$outcome\t${detail:+$detail, }$verdict" > "$copy/outcome"
}

# Report one finished mutant
declare -i done_count=0
declare -a killed=() survived=() equivalent=() waived=() not_run=()
report_mutant() {
  local id=$1 outcome detail
  IFS=$'\t' read -r outcome detail < "$build/$id/outcome" || outcome="not run" detail="no outcome written"
  done_count+=1
  case $outcome in
    killed) killed+=("$id") ;;
    "survived, proved equivalent") equivalent+=("$id") ;;
    survived)
      if [[ ${note[$id]} == waived:* ]]; then
        waived+=("$id")
        outcome="survived (${note[$id]})"
      else
        survived+=("$id")
      fi
      ;;
    *) not_run+=("$id") ;;
  esac
  printf 'mutants: [%d/%d] %s %s:%s against %s: %s, %s\n' "$done_count" "${#ids[@]}" "$id" \
    "${file[$id]}" "$(cat "$build/$id/line" 2> /dev/null || echo '?')" "${test[$id]}" "$outcome" "$detail"
  printf '%s\t%s\t%s\t%s\n' "$id" "${test[$id]}" "$outcome" "$detail" >> "$build/results.tsv"
}

# Run the rows with an equivalence proof first, because the proof follows their test, and then
# the mutants of the longest tests
mapfile -t queue < <(for id in "${ids[@]}"; do
  echo "$([[ ${note[$id]} == equivalent:* ]] && echo 1 || echo 0) ${baseline_seconds[${test[$id]}]:-0} $id"
done | sort -k1,1nr -k2,2nr -k3,3 | cut -d' ' -f3)
declare -A job_ids=()
while [[ ${#queue[@]} -gt 0 || ${#job_ids[@]} -gt 0 ]]; do
  while [[ ${#queue[@]} -gt 0 ]] && slot_take ${#job_ids[@]}; do
    id=${queue[0]}
    queue=("${queue[@]:1}")
    echo "mutants: start $id on ${file[$id]} against ${test[$id]}"
    run_mutant "$id" &
    job_ids[$!]=$id
  done
  slots_wait $((${#queue[@]} > 0)) "${!job_ids[@]}"
  [[ -n $finished ]] || continue
  report_mutant "${job_ids[$finished]}"
  unset "job_ids[$finished]"
  slots_return ${#job_ids[@]}
done

# Summarize
echo "mutants: ${#killed[@]} killed, $((${#survived[@]} + ${#equivalent[@]} + ${#waived[@]})) survived in $((SECONDS - started)) s"
[[ ${#survived[@]} -gt 0 ]] && echo "survivors: ${survived[*]}"
[[ ${#equivalent[@]} -gt 0 ]] && echo "survivors proved equivalent: ${equivalent[*]}"
[[ ${#waived[@]} -gt 0 ]] && echo "waived survivors: ${waived[*]}"
[[ ${#not_run[@]} -gt 0 ]] && echo "not run, so failing: ${not_run[*]}"
[[ ${#survived[@]} -eq 0 && ${#not_run[@]} -eq 0 ]]
