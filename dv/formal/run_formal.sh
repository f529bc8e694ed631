#!/usr/bin/env bash
# Formal proof runner
set -uo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
formal=$root/dv/formal
build=${FORMAL_BUILD:-$root/build/formal}
task_timeout=${FORMAL_TIMEOUT:-540}
jobs=${FORMAL_JOBS:-$(nproc)}
# Proof file and task of each run, the task name naming its folder, longest first
tasks=(proc:scoreboard chain:post_path chain:safety proc:writes proc:reads chain:flush chain:flush_local
  chain:clear ingest:ingest)
summary=$build/summary.txt

if ! command -v sby > /dev/null; then
  echo "formal: sby is not installed, so no proof can run"
  exit 1
fi

rm -rf "$build"
mkdir -p "$build"

# Start the tasks, at most $jobs at a time, each with its own time limit. The limit counts wall
# time, so tasks that shared a small machine all at once would run out of it.
declare -A started=() seconds=()
start_task() {
  local file=${1%%:*} task=${1#*:}
  echo "formal: start $task"
  started[$task]=$SECONDS
  (
    cd "$formal" &&
      timeout --kill-after=30 "$task_timeout" sby -f "$file.sby" -d "$build/$task" "$task" \
        > "$build/$task.log" 2>&1
    echo $? > "$build/$task.rc"
  ) &
}

# Report each task as it ends and start the next
next=0
running=0
remaining=${#tasks[@]}
while ((remaining > 0)); do
  while ((running < jobs && next < ${#tasks[@]})); do
    start_task "${tasks[next]}"
    next=$((next + 1))
    running=$((running + 1))
  done
  sleep 5
  for run in "${tasks[@]}"; do
    task=${run#*:}
    if [[ -n ${started[$task]+set} && -z ${seconds[$task]+set} && -f $build/$task.rc ]]; then
      seconds[$task]=$((SECONDS - started[$task]))
      status=$(awk 'NR == 1 {print $1}' "$build/$task/status" 2> /dev/null)
      echo "formal: $task ${status:-NO STATUS} (${seconds[$task]} s)"
      remaining=$((remaining - 1))
      running=$((running - 1))
    fi
  done
done
wait

engine_of() {
  sed -n '/^\[engines\]/,/^\[/p' "$formal/$1.sby" | awk -v task="$2:" '$1 == task {$1 = ""; sub(/^ /, ""); print}'
}

depth_of() {
  sed -n '/^\[options\]/,/^\[/p' "$formal/$1.sby" | awk -v task="$2:" '$1 == task && $2 == "depth" {print $3}'
}

mode_of() {
  sed -n '/^\[options\]/,/^\[/p' "$formal/$1.sby" | awk -v task="$2:" '$1 == task && $2 == "mode" {print $3}'
}

status=0
{
  printf '%-28s %-11s %-18s %-30s %-34s %s\n' property task engine result depth seconds
  for run in "${tasks[@]}"; do
    file=${run%%:*}
    task=${run#*:}
    log=$build/$task.log
    result=$(awk 'NR == 1 {print $1}' "$build/$task/status" 2> /dev/null)
    engine=$(engine_of "$file" "$task")
    case $(mode_of "$file" "$task"):$engine in
      bmc:*) depth="bounded, $(depth_of "$file" "$task") cycles" ;;
      *:smtbmc*) depth="unbounded, k-induction k = $(depth_of "$file" "$task")" ;;
      *:abc\ pdr) depth="unbounded, property directed" ;;
      *) depth="unknown engine" ;;
    esac
    if [[ ! -r $log || -z $result ]]; then
      result=NOLOG
    elif [[ $(cat "$build/$task.rc" 2> /dev/null) == 124 ]]; then
      result=TIMEOUT
    elif [[ $result == PASS && $(cat "$build/$task.rc" 2> /dev/null) != 0 ]]; then
      result=ERROR
    fi
    [[ $result == PASS ]] || status=1
    # The task proves every assertion left in its model
    list=$build/$task/src/assertions.list
    if [[ ! -s $list ]]; then
      printf '%-28s %-11s %-18s %-30s %-34s %s\n' "(no list)" "$task" "$engine" NOLOG "$depth" \
        "${seconds[$task]:-}"
      status=1
      continue
    fi
    for label in $(sed -e 's:.*[./]::' "$list" | sort); do
      # An undecided task also prints the assertions that fail its induction step
      shown=$result
      failed=0
      grep -q "failed assertion.*[.\\]$label at" "$log" 2> /dev/null && failed=1
      if [[ $result == FAIL ]] && ((failed)); then
        shown=FAIL
      elif [[ $result == UNKNOWN ]] && ((failed)); then
        shown="UNKNOWN (induction step fails)"
      elif [[ $result != PASS ]]; then
        shown="$result (undecided)"
      fi
      printf '%-28s %-11s %-18s %-30s %-34s %s\n' "$label" "$task" "$engine" "$shown" "$depth" \
        "${seconds[$task]:-}"
    done
  done
} > "$summary"

cat "$summary"
if ((status)); then
  echo "formal: FAILED, logs in ${build#"$root"/}"
  exit 1
fi
echo "formal: every proof passed"
