#!/usr/bin/env bash
# usage: dv/coverage_sim.sh BUILD_DIR FILE_LISTS TOP SEED [PLUSARG...]
#        dv/coverage_sim.sh --build FILE_LISTS TOP
# The first form has the interface of the simulator wrapper and writes
# coverage.dat into BUILD_DIR; the second only compiles the model.
set -euo pipefail

build_only=0
if [ "${1:-}" = --build ]; then
  build_only=1
  shift
  if [ $# -ne 2 ]; then
    echo "usage: $0 --build FILE_LISTS TOP" >&2
    exit 2
  fi
  set -- "" "$1" "$2" 0
fi
if [ $# -lt 4 ]; then
  echo "usage: $0 BUILD_DIR FILE_LISTS TOP SEED [PLUSARG...]" >&2
  exit 2
fi

build_dir=$1
file_lists=$2
top=$3
seed=$4
shift 4

root=${RB_ROOT:-$(cd "$(dirname "$0")/.." && pwd)}
models=${RB_COVERAGE_MODELS:-$root/build/coverage_models}
jobs=${RB_COVERAGE_BUILD_JOBS:-2}

# every source of a list, nested lists included
sources=()
collect() {
  local list=$1 dir word rest
  dir=$(cd "$(dirname "$list")" && pwd)
  while read -r word rest || [ -n "$word" ]; do
    case "$word" in
      '' | '#'* | '//'* | +*) ;;
      -F) collect "$dir/$rest" ;;
      -f) collect "$rest" ;;
      -*) ;;
      *) sources+=("$dir/$word") ;;
    esac
  done <"$list"
}

list_args=()
IFS=',' read -r -a lists <<<"$file_lists"
for list in "${lists[@]}"; do
  if [ ! -f "$list" ]; then
    echo "coverage_sim.sh: no file list $list" >&2
    exit 2
  fi
  list="$(cd "$(dirname "$list")" && pwd)/$(basename "$list")"
  list_args+=(-F "$list")
  collect "$list"
done

# the cover points bind into the block's units and need its package
for source in "${sources[@]}"; do
  if [ "$(basename "$source")" = rb_pkg.sv ]; then
    list_args+=(-F "$root/rtl/chk/cover.f")
    collect "$root/rtl/chk/cover.f"
    break
  fi
done

flags=(--binary --timing --assert --coverage-line --coverage-user
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style)

# a model is reused only while its sources, lists, settings and flags are unchanged
config=$root/dv/coverage.vlt
key=$(printf '%s\n' "$top" "${list_args[@]}" "${flags[@]}" | sha1sum | cut -c1-16)
stamp=$(cat "${sources[@]}" "${lists[@]}" "$config" | sha1sum | cut -d ' ' -f 1)
model_dir=$models/$top-$key
mkdir -p "$model_dir"

build() {
  if [ -x "$model_dir/sim" ] && [ "$(cat "$model_dir/stamp" 2>/dev/null)" = "$stamp" ]; then
    return 0
  fi
  rm -rf "$model_dir"
  mkdir -p "$model_dir"
  verilator "${flags[@]}" --top-module "$top" -j "$jobs" --Mdir "$model_dir" -o sim \
    "$config" "${list_args[@]}" >"$model_dir/build.log" 2>&1 || return 1
  echo "$stamp" >"$model_dir/stamp"
}

if ! (
  flock 9
  build
) 9>"$model_dir.lock"; then
  tail -n 60 "$model_dir/build.log"
  exit 2
fi
if [ "$build_only" -eq 1 ]; then
  exit 0
fi

# Every variable starts at zero. Verilator has no unknown value, and a random
# start would also scramble testbench state that the simulator leaves unknown.
# A failed assertion would stop the run before its coverage is written, so the
# run goes on to its end and is failed here on any error it printed.
mkdir -p "$build_dir"
cd "$build_dir"
rm -f coverage.dat
set +e
"$model_dir/sim" +verilator+seed+"$seed" +verilator+rand+reset+0 \
  +verilator+error+limit+1000000 \
  +verilator+coverage+file+"$PWD/coverage.dat" "$@" 2>&1 | tee run.log
result=${PIPESTATUS[0]}
set -e
if [ ! -s coverage.dat ]; then
  echo "coverage_sim.sh: the run wrote no coverage data"
  exit 1
fi
if [ "$result" -ne 0 ] || grep -q '%Error' run.log; then
  exit 1
fi
exit 0
