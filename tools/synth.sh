#!/usr/bin/env bash
# usage: tools/synth.sh TOP FILE_LIST SDC OUT_DIR
# Synthesizes TOP from FILE_LIST to the ASAP7 slow corner (RVT cells, then the
# macros, whose Liberty files come last because the first sets the units).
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

lib_args=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  lib_args+=(--lib "$platform/asap7sc7p5t_$group")
done
for macro in "$platform"/fakeram7_*.lib; do
  lib_args+=(--lib "$macro")
done

mkdir -p "$out_dir"
gatesyn --top "$top" "${lib_args[@]}" --sdc "$sdc" --same-polarity \
  --threads "$(nproc)" \
  -o "$out_dir/$top.v" -F "$file_list" 2>&1 | tee "$out_dir/$top.log"
