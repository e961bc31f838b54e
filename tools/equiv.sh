#!/usr/bin/env bash
# usage: tools/equiv.sh TOP "NAME=VALUE .." FILE_LIST NETLIST STAGES_DIR WORK_DIR
set -euo pipefail

top=$1
params=$2
file_list=$(realpath "$3")
netlist=$4
stages=$5
work=$6

lib_dir=${FLOW_HOME:?FLOW_HOME must point at the flow scripts}/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)

# macros stay boxes, compared at their pins
for macro in ${RAM_MACROS:-fakeram7_2048x39}; do
  libs+=("$lib_dir/$macro.lib")
done

# the checker refuses inputs in its working folder and paths through links
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# reference from the RTL, read as synthesis reads it
args=(--top "$top" --findings "$work/in/findings.txt" -o "$work/in/ref.v")
for p in $params; do args+=(-G "$p"); done
for l in "${libs[@]}"; do args+=(--lib "$l"); done

if ! gatesyn ref "${args[@]}" -f "$file_list" > "$work/ref.log" 2>&1; then
  tail -20 "$work/ref.log"
  exit 1
fi

# an x or an open case of the RTL may take any value in the netlist
golden_x=free
if grep -q -E "^(x|undriven|full_case|parallel_case) " "$work/in/findings.txt"; then
  golden_x=dont_care
fi

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: [%s]\n" "$(printf "'%s', " "${libs[@]}" | sed 's/, $//')"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: ${EQUIV_WALL_S:-3600}"
  echo "report_json: 'report.json'"
} > "$work/job.yaml"

cd "$work"
status=0
eqcheck --config job.yaml > equiv.log 2>&1 || status=$?
grep "Verdict" equiv.log || echo "no verdict in $work/equiv.log"
if [ "$status" -ne 0 ]; then
  echo "equivalence of $top failed with exit $status (only 0 passes)"
  exit 1
fi
