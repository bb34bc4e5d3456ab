#!/usr/bin/env bash
# usage: dv/coverage_sim.sh BUILD_DIR FILE_LISTS TOP SEED [PLUSARG...]
# Same interface as the simulator wrapper: builds the test with Verilator's
# line and branch coverage and writes coverage.dat into BUILD_DIR.
set -euo pipefail

if [ $# -lt 4 ]; then
  echo "usage: $0 BUILD_DIR FILE_LISTS TOP SEED [PLUSARG...]" >&2
  exit 2
fi

build_dir=$1
file_lists=$2
top=$3
seed=$4
shift 4

list_args=()
IFS=',' read -r -a lists <<<"$file_lists"
for list in "${lists[@]}"; do
  list_args+=(-F "$list")
done

mkdir -p "$build_dir"
cd "$build_dir"

if ! verilator --binary --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --top-module "$top" -j 2 -o sim "${list_args[@]}" >build.log 2>&1; then
  cat build.log
  exit 2
fi

set +e
./obj_dir/sim +verilator+seed+"$seed" +verilator+rand+reset+2 "$@"
result=$?
set -e
exit "$result"
