#!/usr/bin/env bash
# usage: tools/equivalence.sh TOP NETLIST STAGES WORK_DIR FILE_LIST [NAME=VALUE...]
# Proves NETLIST (a routed unit) equal to TOP from FILE_LIST at the given top
# parameters, guided by the synthesis stages in STAGES. Exit 0 only on a proof.
set -euo pipefail

if [ $# -lt 5 ]; then
  echo "usage: $0 TOP NETLIST STAGES WORK_DIR FILE_LIST [NAME=VALUE...]" >&2
  exit 2
fi

top=$1
netlist=$2
stages=$3
work=$4
file_list=$5
shift 5
platform=${FLOW_HOME:?FLOW_HOME must name the flow scripts folder}/platforms/asap7/lib/NLDM
# rb_acq needs about 1,400 s on one thread and ran past 1,800 s on a
# loaded machine, so the budget leaves room for that.
budget=${EQCHECK_BUDGET_S:-5400}

for input in "$netlist" "$file_list"; do
  test -f "$input" || { echo "equivalence: no file $input" >&2; exit 1; }
done
test -d "$stages" || { echo "equivalence: no stages folder $stages" >&2; exit 1; }

libraries=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libraries+=("$platform/asap7sc7p5t_$group")
done
macros=("$platform"/fakeram7_*.lib)

# eqcheck refuses paths through links and inputs in its own folder
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
file_list=$(cd "$(dirname "$file_list")" && pwd -P)/$(basename "$file_list")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

parameters=()
for word in "$@"; do
  parameters+=(-G "$word")
done
lib_args=()
for library in "${macros[@]}"; do
  lib_args+=(--lib "$library")
done
gatesyn ref --top "$top" "${parameters[@]}" "${lib_args[@]}" --threads "${NUM_CORES:-4}" \
  --findings "$work/in/ref.found" -o "$work/in/ref.v" -F "$file_list" >"$work/ref.log" 2>&1 ||
  { cat "$work/ref.log"; echo "equivalence: $top: no reference" >&2; exit 1; }

# every clock input of the unit
clocks=()
for clock in clk core_clk fe_clk; do
  if grep -Eq "^\s*input\s+$clock\s*;" "$work/in/net.v"; then
    clocks+=("'$clock'")
  fi
done
if [ ${#clocks[@]} -eq 0 ]; then
  echo "equivalence: $top: no clock input in the netlist" >&2
  exit 1
fi

quoted=()
for library in "${libraries[@]}" "${macros[@]}"; do
  quoted+=("'$library'")
done

write_job() {
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [$(IFS=,; echo "${quoted[*]}")]"
    echo "mode: replace"
    echo "golden_x: $1"
    echo "coarse_cells: true"
    echo "clock: [$(IFS=,; echo "${clocks[*]}")]"
    # with two clocks the pulse guard is off, so crossings are not checked here
    if [ ${#clocks[@]} -gt 1 ]; then
      echo "control_rule: off"
    fi
    echo "hints: ['in/stages']"
    echo "threads: ${NUM_CORES:-4}"
    echo "budget_wall_s: $budget"
    echo "report_json: 'report.json'"
  } >"$work/job.yaml"
}

run_check() {
  write_job "$1"
  set +e
  (cd "$work" && eqcheck --config job.yaml) >"$work/eqcheck.log" 2>&1
  status=$?
  set -e
}

# An x of the reference may take any value only where the findings name
# one, and only after the stricter check has found a difference or no
# answer. A read past the end of an array is such an x, and with it the
# stricter check can find no partner for many registers and give up.
golden_x=free
run_check $golden_x
if [ $status -ne 0 ] && [ $status -le 2 ] &&
  grep -Eq "^(x|undriven|full_case|parallel_case) " "$work/in/ref.found"; then
  mv "$work/eqcheck.log" "$work/eqcheck.free.log"
  golden_x=dont_care
  run_check $golden_x
fi

tail -n 5 "$work/eqcheck.log"
case $status in
  0) echo "equivalence: $top: routed netlist proved equal to the RTL (golden_x $golden_x)" ;;
  1) echo "equivalence: $top: not equal, see $work/eqcheck.log" ;;
  2) echo "equivalence: $top: no answer within $budget s, which is a failure" ;;
  *) echo "equivalence: $top: check refused or could not run (exit $status)" ;;
esac
exit $((status == 0 ? 0 : 1))
