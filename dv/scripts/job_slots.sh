# Job slots
#
# Sourced by the runners, which set $jobs first. Under make -j a runner draws on make's job
# server, so that all the steps of one make call together run no more jobs than -j allows. It
# owns the slot of its own recipe and takes one token from the server for every further job.
# Without a job server it runs up to $jobs at once.

slots_fifo=$(sed -n 's/.*--jobserver-auth=fifo:\([^ ]*\).*/\1/p' <<< "${MAKEFLAGS:-}")
slots_held=""
if [[ -n $slots_fifo && -p $slots_fifo ]]; then
  exec {slots_fd}> "$slots_fifo"
  trap 'slots_return 0' EXIT
else
  slots_fifo=""
fi

# Succeed when one more job may start beside $1 running ones. The token is read without
# waiting, because a read that bash times out can lose the token it was taking.
slot_take() {
  local token
  (($1 < jobs)) || return 1
  if (($1 == 0)) || [[ -z $slots_fifo ]]; then
    return 0
  fi
  token=$(dd if="$slots_fifo" iflag=nonblock bs=1 count=1 status=none 2> /dev/null)
  [[ -n $token ]] || return 1
  slots_held+=$token
}

# Give back the tokens that $1 running jobs no longer need
slots_return() {
  local keep=$(($1 > 0 ? $1 - 1 : 0))
  while ((${#slots_held} > keep)); do
    printf '%s' "${slots_held: -1}" >&"$slots_fd"
    slots_held=${slots_held%?}
  done
}

# Wait for one of the given jobs to end, its pid in $finished and its status returned. While
# work waits to start ($1 is 1), look once and come back after half a second, because a token
# or a shared build can come first.
slots_wait() {
  local polling=$1 pid
  shift
  finished=""
  if [[ $polling -eq 0 ]]; then
    wait -n -p finished "$@"
    return
  fi
  for pid in "$@"; do
    if ! kill -0 "$pid" 2> /dev/null; then
      finished=$pid
      wait "$pid"
      return
    fi
  done
  sleep 0.5
  return 0
}
