#!/usr/bin/env bash
# usage: tools/gate_sim.sh BUILD_DIR FILE_LIST TOP NETLIST SEED [PLUSARG...]
# Runs a testbench against a netlist with the ASAP7 RVT cell models, timing
# off and every register starting unknown. Exit 0 only on a run that ended
# with TEST PASSED and no error.
set -euo pipefail

if [ $# -lt 5 ]; then
  echo "usage: $0 BUILD_DIR FILE_LIST TOP NETLIST SEED [PLUSARG...]" >&2
  exit 2
fi

build_dir=$1
file_list=$2
top=$3
netlist=$4
seed=$5
shift 5
cells=${FLOW_HOME:?FLOW_HOME must name the flow scripts folder}/platforms/asap7/verilog/stdcell

for input in "$file_list" "$netlist"; do
  test -f "$input" || { echo "gate: no file $input" >&2; exit 1; }
done
file_list=$(cd "$(dirname "$file_list")" && pwd)/$(basename "$file_list")
netlist=$(cd "$(dirname "$netlist")" && pwd)/$(basename "$netlist")

models=("$cells"/asap7sc7p5t_*_RVT_*.v "$cells/empty.v")
model_args=()
for model in "${models[@]}"; do
  model_args+=(-v "$model")
done

mkdir -p "$build_dir"
cd "$build_dir"
rm -f status.txt sim.log

set +e
poppy sim -F "$file_list" "$netlist" "${model_args[@]}" --top "$top" --seed "$seed" \
  --timescale 1ns/1ps -nospecify --threads "${NUM_CORES:-4}" \
  --status status.txt --status-ended "$@" >sim.log 2>&1
result=$?
set -e

tail -n 5 sim.log
if [ "$result" -ne 0 ]; then
  echo "gate: $top: simulator exited $result, see $build_dir/sim.log"
  exit 1
fi
if grep -Eiq "test failed|\berror\b|\bfatal\b" sim.log || ! grep -qx "TEST PASSED" sim.log; then
  echo "gate: $top: the run did not pass, see $build_dir/sim.log"
  exit 1
fi
echo "gate: $top: passed"
