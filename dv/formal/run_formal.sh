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

source "$root/dv/scripts/job_slots.sh"

if ! command -v sby > /dev/null; then
  echo "formal: sby is not installed, so no proof can run"
  exit 1
fi

rm -rf "$build"
mkdir -p "$build"

# Start the tasks, longest first. Each task stops after $task_timeout s of processor time in
# any of its processes, and fails when all of them together used more, so that the limit is
# the same on a loaded or a small machine. A wall limit of four times as much ends a task that
# hangs.
declare -A started=() seconds=() task_of=()
start_task() {
  local file=${1%%:*} task=${1#*:}
  echo "formal: start $task"
  started[$task]=$SECONDS
  (
    ulimit -t "$task_timeout"
    cd "$formal" &&
      timeout --kill-after=30 $((4 * task_timeout)) sby -f "$file.sby" -d "$build/$task" "$task" \
        > "$build/$task.log" 2>&1
    echo $? > "$build/$task.rc"
    # Sum the processor time of the task's processes, which times gives only outside a pipe
    times > "$build/$task.times"
    awk 'NR == 2 { split($1, user, /[ms]/); split($2, kernel, /[ms]/)
      printf "%d\n", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] }' "$build/$task.times" > "$build/$task.cpu"
  ) &
  task_of[$!]=$task
}

# Take the status that sby wrote, unless the task ran out of time or left no status
result_of() {
  local result rc cpu
  result=$(awk 'NR == 1 {print $1}' "$build/$1/status" 2> /dev/null)
  rc=$(cat "$build/$1.rc" 2> /dev/null)
  cpu=$(cat "$build/$1.cpu" 2> /dev/null)
  if [[ $rc == 124 || ${cpu:-0} -ge $task_timeout ]]; then
    echo TIMEOUT
  elif [[ ! -r $build/$1.log || -z $result ]]; then
    echo NOLOG
  elif [[ $result == PASS && $rc != 0 ]]; then
    echo ERROR
  else
    echo "$result"
  fi
}

# Report each task as it ends and start the next
next=0
while ((next < ${#tasks[@]} || ${#task_of[@]} > 0)); do
  while ((next < ${#tasks[@]})) && slot_take ${#task_of[@]}; do
    start_task "${tasks[next]}"
    next=$((next + 1))
  done
  slots_wait $((next < ${#tasks[@]})) "${!task_of[@]}"
  [[ -n $finished ]] || continue
  task=${task_of[$finished]}
  unset "task_of[$finished]"
  slots_return ${#task_of[@]}
  seconds[$task]=$((SECONDS - started[$task]))
  echo "formal: $task $(result_of "$task") (${seconds[$task]} s, $(cat "$build/$task.cpu") s of processor time)"
done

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
  printf '%-28s %-11s %-18s %-30s %-34s %-8s %s\n' property task engine result depth seconds "cpu seconds"
  for run in "${tasks[@]}"; do
    file=${run%%:*}
    task=${run#*:}
    log=$build/$task.log
    result=$(result_of "$task")
    cpu=$(cat "$build/$task.cpu" 2> /dev/null)
    engine=$(engine_of "$file" "$task")
    case $(mode_of "$file" "$task"):$engine in
      bmc:*) depth="bounded, $(depth_of "$file" "$task") cycles" ;;
      *:smtbmc*) depth="unbounded, k-induction k = $(depth_of "$file" "$task")" ;;
      *:abc\ pdr) depth="unbounded, property directed" ;;
      *) depth="unknown engine" ;;
    esac
    [[ $result == PASS ]] || status=1
    # The task proves every assertion left in its model
    list=$build/$task/src/assertions.list
    if [[ ! -s $list ]]; then
      [[ $result == TIMEOUT ]] || result=NOLOG
      printf '%-28s %-11s %-18s %-30s %-34s %-8s %s\n' "(no list)" "$task" "$engine" "$result" "$depth" \
        "${seconds[$task]:-}" "$cpu"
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
      printf '%-28s %-11s %-18s %-30s %-34s %-8s %s\n' "$label" "$task" "$engine" "$shown" "$depth" \
        "${seconds[$task]:-}" "$cpu"
    done
  done
} > "$summary"

cat "$summary"
if ((status)); then
  echo "formal: FAILED, logs in ${build#"$root"/}"
  exit 1
fi
echo "formal: every proof passed"
