#!/usr/bin/env bash
# usage: [SYNTH_TRADEOFF=K] tools/synth.sh TOP FILE_LIST SDC OUT_DIR
# Synthesizes TOP from FILE_LIST to the ASAP7 slow corner (RVT cells, then the
# macros, whose Liberty files come last because the first sets the units).
# The netlist and the reports of results, estimated paths, worst paths, cell
# usage and memories land in OUT_DIR.
set -euo pipefail

if [ $# -ne 4 ]; then
  echo "usage: $0 TOP FILE_LIST SDC OUT_DIR" >&2
  exit 2
fi

top=$1
file_list=$2
sdc=$3
out_dir=$4
platform=${FLOW_HOME:?FLOW_HOME must name the flow scripts folder}/platforms/asap7/lib/NLDM
script_dir=$(cd "$(dirname "$0")" && pwd)

libraries=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libraries+=("$platform/asap7sc7p5t_$group")
done
for macro in "$platform"/fakeram7_*.lib; do
  libraries+=("$macro")
done

for input in "$file_list" "$sdc"; do
  test -f "$input" || { echo "synth: no file $input" >&2; exit 1; }
done

mkdir -p "$out_dir"
rm -f "$out_dir/$top".*
GATESYN_THREADS=${NUM_CORES:-4} gatesyn "$script_dir/synth.tcl" "$top" "$file_list" "$sdc" "$out_dir" \
  "${libraries[@]}" 2>&1 | tee "$out_dir/$top.log"

# a run counts only with its netlist and every report
for report in v results.txt estimate.txt checks.txt cells.txt; do
  test -s "$out_dir/$top.$report" ||
    { echo "synth: $out_dir/$top.$report missing or empty" >&2; exit 1; }
done
test -f "$out_dir/$top.memories.txt" ||
  { echo "synth: $out_dir/$top.memories.txt missing" >&2; exit 1; }
# a constraint that was not applied, or a missed clock, fails the run
if grep -q "SDC-002" "$out_dir/$top.log"; then
  echo "synth: constraints of $sdc not applied (SDC-002 above)" >&2
  exit 1
fi
summary=$(grep -h "FLOW-040" "$out_dir/$top.log" || true)
if [ -z "$summary" ]; then
  echo "synth: no timing summary (FLOW-040) in $out_dir/$top.log" >&2
  exit 1
fi
if [ -n "${SYNTH_TRADEOFF:-}" ]; then
  grep -q "the period comes to" <<<"$summary" ||
    { echo "synth: no free period in the timing summary" >&2; exit 1; }
elif ! grep -q "is met with" <<<"$summary"; then
  # a unit for layout goes on, because the routed timing decides there
  if [ -n "${SYNTH_LAYOUT_DECIDES:-}" ]; then
    echo "synth: $top misses its clock by the estimate, the layout decides" >&2
  else
    echo "synth: $top misses its clock, worst paths in $out_dir/$top.estimate.txt" >&2
    exit 1
  fi
fi
