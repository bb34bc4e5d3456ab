#!/usr/bin/env bash
# usage: dv/coverage_sim.sh BUILD_DIR FILE_LISTS TOP SEED [PLUSARG...]
# Same interface as the simulator wrapper: runs the test in a Verilator build
# with line and branch coverage and writes coverage.dat into BUILD_DIR.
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
  if [ ! -f "$list" ]; then
    echo "coverage_sim.sh: no file list $list" >&2
    exit 2
  fi
  list_args+=(-F "$(cd "$(dirname "$list")" && pwd)/$(basename "$list")")
done

mkdir -p "$build_dir"
build_dir=$(cd "$build_dir" && pwd)

# tests with the same top and lists share one model; the lock keeps parallel
# tests from building it twice, and an unchanged model is not rebuilt
root=${RB_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}
models=${RB_COVERAGE_MODELS:-$root/build/coverage_models}
key=$(printf '%s\n' "$top" "${list_args[@]}" | sha1sum | cut -c1-16)
model_dir=$models/$top-$key
mkdir -p "$model_dir"

if ! flock "$model_dir.lock" \
  verilator --binary --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --top-module "$top" -j 2 --Mdir "$model_dir" -o sim "${list_args[@]}" \
  >"$build_dir/build.log" 2>&1; then
  cat "$build_dir/build.log"
  exit 2
fi

# a failed assertion would stop the run before its coverage is written, so
# the run goes on to its end and is failed here on any error it printed
cd "$build_dir"
set +e
"$model_dir/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+error+limit+1000000 \
  +verilator+coverage+file+"$build_dir/coverage.dat" "$@" 2>&1 | tee run.log
result=${PIPESTATUS[0]}
set -e
if [ ! -s "$build_dir/coverage.dat" ]; then
  echo "coverage_sim.sh: the run wrote no coverage data"
  exit 1
fi
if [ "$result" -ne 0 ] || grep -q '%Error' run.log; then
  exit 1
fi
exit 0
