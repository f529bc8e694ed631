#!/usr/bin/env bash
# Run one test in the simulator
set -euo pipefail

# Say whether a cache folder holds a stored image. The simulator stores the image under a
# temporary name and renames it before the run starts, so a test that starts once it is there
# reuses it.
if [[ ${1:-} == --built ]]; then
  compgen -G "$2/*.image" > /dev/null
  exit
fi

if [[ $# -lt 3 ]]; then
  echo "usage: sim_test.sh FILE_LIST TOP SEED [PLUSARGS...]" >&2
  echo "       sim_test.sh --built CACHE_FOLDER" >&2
  exit 2
fi

file_list=$1
top=$2
seed=$3
shift 3

# Reuse the image of an earlier build of the same sources when the runner names a cache folder.
# The simulator checks every source and include against the image and builds again on a change.
cache_options=()
if [[ -n ${SIM_CACHE:-} ]]; then
  cache_options=(--cache "$SIM_CACHE")
fi

# Keep assertions on and let $error end the run with a non-zero status
exec ${SIM:-poppy sim} ${SIM_FLAGS:-} "${cache_options[@]}" -F "$file_list" --top "$top" --seed "$seed" "$@"
