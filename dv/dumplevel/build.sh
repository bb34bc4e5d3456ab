#!/usr/bin/env bash
# usage: dv/dumplevel/build.sh [BUILD_DIR]
# Compile the dump-level harness; concurrent callers wait on one lock and
# share the build. DL_RTL_ROOT names another tree holding the rtl/ folder.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
rtl_root=${DL_RTL_ROOT:-$root}
build_dir=${1:-$root/build/dumplevel}
mkdir -p "$build_dir"

lists=()
for list in pkg/pkg.f if/if.f models/models.f lib/lib.f comb/comb.f loop/loop.f sync/sync.f chk/loop_chk.f chk/comb_chk.f chk/sync_chk.f; do
  lists+=(-F "$rtl_root/rtl/$list")
done

sources=()
for list in "${lists[@]}"; do
  [ "$list" = -F ] && continue
  while read -r name _ || [ -n "$name" ]; do
    case "$name" in '' | '#'* | -*) ;; *) sources+=("$(dirname "$list")/$name") ;; esac
  done <"$list"
done
sources+=("$root/dv/dumplevel/dl_harness.sv" "$root/dv/dumplevel/build.sh")

(
  flock 9
  stamp=$(cat "${sources[@]}" | md5sum | cut -d ' ' -f 1)
  if [ -x "$build_dir/obj/dl_harness" ] && [ "$(cat "$build_dir/obj/sources.md5" 2>/dev/null)" = "$stamp" ]; then
    exit 0
  fi
  rm -f "$build_dir/obj/sources.md5"
  verilator --binary --assert -O3 -Wno-fatal -Wno-lint -Wno-style \
    --top-module dl_harness -Mdir "$build_dir/obj" -o dl_harness \
    -MAKEFLAGS OPT_FAST=-O2 -j 2 \
    "${lists[@]}" "$root/dv/dumplevel/dl_harness.sv" >"$build_dir/build.log" 2>&1 ||
    { tail -40 "$build_dir/build.log"; exit 2; }
  echo "$stamp" >"$build_dir/obj/sources.md5"
) 9>"$build_dir/.lock"
echo "$build_dir/obj/dl_harness"
