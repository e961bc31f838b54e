#!/usr/bin/env bash
# usage: tools/synth.sh TOP "NAME=VALUE .." FILE_LIST OUTPUT_DIR
set -euo pipefail

top=$1
params=$2
file_list=$3
out=$4

lib_dir=${FLOW_HOME:?FLOW_HOME must point at the flow scripts}/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)

# macro libraries last, since the first library sets the time unit
for macro in ${RAM_MACROS:-fakeram7_2048x39}; do
  libs+=("$lib_dir/$macro.lib")
done

# timing models of blocks synthesized apart, which stand in for the modules of their names
for model in ${SYNTH_MODELS:-}; do
  libs+=("$model")
done

args=(--top "$top" --sdc "${SYNTH_SDC:-syn/msw.sdc}" --same-polarity --threads "${SYNTH_THREADS:-2}" --mem-max-bits "${SYNTH_MEM_MAX_BITS:-4096}")
for p in $params; do args+=(-G "$p"); done
for box in ${SYNTH_BLACKBOX:-}; do args+=(--blackbox "$box" --boxes-by-parameters); done
for l in "${libs[@]}"; do args+=(--lib "$l"); done
for cell in '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'; do args+=(--dont-use "$cell"); done

mkdir -p "$out"
echo "synthesis of $top ($params) into $out"
if ! gatesyn "${args[@]}" --stat "$out/cells.txt" --stages "$out/stages" -o "$out/netlist.v" \
  -f "$file_list" > "$out/synth.log" 2>&1; then
  tail -30 "$out/synth.log"
  exit 1
fi
grep -i -E "slack|period|area|Warning" "$out/synth.log" | head -20 || true

# worst setup slack of the estimate in ps, for the scripts outside tools/
result=$(grep -E "^Note: \[FLOW-040\]" "$out/synth.log" | tail -1)
if [[ $result =~ "is met with "([0-9.]+)" ps to spare" ]]; then
  echo "${BASH_REMATCH[1]}" > "$out/slack.txt"
elif [[ $result =~ "is missed by "([0-9.]+)" ps" ]]; then
  echo "-${BASH_REMATCH[1]}" > "$out/slack.txt"
else
  echo "no slack in $out/synth.log"
  rm -f "$out/slack.txt"
  exit 1
fi
echo "worst setup slack $(cat "$out/slack.txt") ps"
