#!/usr/bin/env bash
# Usage: tools/mutant_equiv.sh ROW_ID
# Proves a mutant row equal to the unchanged RTL of its module: gatesyn writes
# the word-level reference of the original module and synthesizes the mutated
# copy, and eqcheck compares the two. Only exit 0 is a proof.
set -euo pipefail

row_id=${1:?usage: tools/mutant_equiv.sh ROW_ID}
root=$(cd "$(dirname "$0")/.." && pwd)
work="$root/build/equiv/$row_id"
platform=${FLOW_HOME:?FLOW_HOME must name the flow scripts folder}/platforms/asap7/lib/NLDM

rm -rf "$work"
mkdir -p "$work/in" "$work/out" "$work/libs"

# mutated copy of the row's file, and the unit's sources around it
read -r file top < <(python3 - "$root" "$row_id" "$work/in" <<'EOF'
import csv, sys
from pathlib import Path
root, row_id, out = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
rows = {row["id"]: row for row in csv.DictReader((root / "dv/mutants/table.csv").open(newline=""))}
if row_id not in rows:
    sys.exit(f"mutant_equiv: no row {row_id}")
row = rows[row_id]
lines = (root / row["file"]).read_text().splitlines(keepends=True)
index = int(row["line"]) - 1
if lines[index].split("//")[0].strip() != row["old"]:
    sys.exit(f"mutant_equiv: line {row['line']} of {row['file']} does not hold the old text")
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + row["new"] + "\n"
name = Path(row["file"]).name
(out / name).write_text("".join(lines))
print(row["file"], Path(row["file"]).stem)
EOF
)
unit_dir=$(dirname "$root/$file")
sources=()
for list in "$root/rtl/pkg/pkg.f" "$root/rtl/if/if.f" "$root/rtl/lib/lib.f" "$unit_dir"/*.f; do
  while read -r entry; do
    [[ -z "$entry" || "$entry" == //* || "$entry" == \#* ]] && continue
    sources+=("$(dirname "$list")/$entry")
  done < "$list"
done
mutated=()
for source in "${sources[@]}"; do
  if [[ "$(basename "$source")" == "$(basename "$file")" ]]; then
    mutated+=("$work/in/$(basename "$file")")
  else
    mutated+=("$source")
  fi
done

# the cell libraries, unpacked, since the checker reads plain Liberty
libraries=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  plain="$work/libs/${group%.gz}"
  if [[ "$group" == *.gz ]]; then
    zcat "$platform/asap7sc7p5t_$group" > "$plain"
  else
    cp "$platform/asap7sc7p5t_$group" "$plain"
  fi
  libraries+=("$plain")
done
lib_args=()
for library in "${libraries[@]}"; do lib_args+=(--lib "$library"); done

cd "$work"
gatesyn ref --top "$top" -o in/golden.v --findings in/golden.findings "${sources[@]}"
gatesyn --top "$top" "${lib_args[@]}" --threads 2 --same-polarity --stages out/st \
  -o out/mutant.v "${mutated[@]}" > synth.log 2>&1 || { cat synth.log; exit 1; }

{
  echo "input_paths:"
  echo "  - ['in/golden.v', 'in/golden.v.boxes']"
  echo "  - ['out/mutant.v', 'in/golden.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: [%s]\n" "$(for library in "${libraries[@]}"; do
    printf "'libs/%s'," "$(basename "$library")"; done | sed 's/,$//')"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['out/st']"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: 600"
} > job.yaml

status=0
eqcheck --config job.yaml > eqcheck.log 2>&1 || status=$?
grep -i "verdict" eqcheck.log || tail -n 5 eqcheck.log
if [[ $status -ne 0 ]]; then
  echo "mutant_equiv: $row_id not proved equal (exit $status)"
  exit 1
fi
echo "mutant_equiv: $row_id proved equal to the unchanged $top"
