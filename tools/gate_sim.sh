#!/usr/bin/env bash
# Run one test on a netlist in the simulator
set -euo pipefail

if [[ $# -lt 4 ]]; then
  echo "usage: gate_sim.sh NETLIST FILE_LIST TOP SEED [PLUSARGS...]" >&2
  exit 2
fi
netlist=$1
file_list=$2
top=$3
seed=$4
shift 4

# Functional cell models of the kit, with timing paths and checks off
models=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
cells=("$models"/asap7sc7p5t_*_RVT_*.v "$models"/empty.v)
for file in "${cells[@]}" "$netlist" "$file_list"; do
  if [[ ! -f $file ]]; then
    echo "gate_sim: $file is missing" >&2
    exit 1
  fi
done

# Start in four states with every flop unknown, assertions on
exec ${SIM:-poppy sim} ${SIM_FLAGS:-} -nospecify "${cells[@]}" "$netlist" \
  -F "$file_list" --top "$top" --seed "$seed" "$@"
