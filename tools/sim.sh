#!/usr/bin/env bash
# usage: tools/sim.sh BUILD_DIR FILE_LISTS TOP SEED [PLUSARG...]
# FILE_LISTS is a comma-separated list of .f files. Exit 0 on a run that
# ended without errors, 1 on a failed run, 2 when the design did not build.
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
modules=()

# design modules of a list, one module per file, for the random start state
collect_modules() {
  local list=$1
  local dir
  dir=$(cd "$(dirname "$list")" && pwd)
  local word rest path
  while read -r word rest || [ -n "$word" ]; do
    case "$word" in
      '' | '#'* | '//'* | +*) ;;
      -F) collect_modules "$dir/$rest" ;;
      -f) collect_modules "$rest" ;;
      -*) ;;
      *)
        path="$dir/$word"
        case "$path" in
          */rtl/chk/* | */rtl/models/* | */rtl/pkg/* | */rtl/if/*) ;;
          */rtl/*.sv) modules+=("$(basename "$path" .sv)") ;;
        esac
        ;;
    esac
  done <"$list"
}

IFS=',' read -r -a lists <<<"$file_lists"
for list in "${lists[@]}"; do
  if [ ! -f "$list" ]; then
    echo "sim.sh: no file list $list" >&2
    exit 2
  fi
  list_args+=(-F "$(cd "$(dirname "$list")" && pwd)/$(basename "$list")")
  collect_modules "$list"
done

random_args=()
for module in "${modules[@]}"; do
  random_args+=(--two-state-module "$module")
done

mkdir -p "$build_dir"
cd "$build_dir"
rm -f status.txt

set +e
poppy sim "${list_args[@]}" --top "$top" --seed "$seed" --timescale 1ns/1ps \
  --two-state="random:$seed" "${random_args[@]}" \
  --status status.txt --status-ended "$@"
result=$?
set -e

if [ ! -s status.txt ] || [ "$(head -n 1 status.txt | cut -d ' ' -f 1)" = refused ]; then
  exit 2
fi
if [ "$result" -ne 0 ]; then
  exit 1
fi
exit 0
