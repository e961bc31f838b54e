#!/usr/bin/env bash
# usage: scripts/mutants_draw.sh UNITS [COUNT] > TABLE
# A unit line reads "unit [test]". Without a test, each file takes the unit's test whose
# name shares a word with the file name, else the unit's first test.
set -euo pipefail

units_file=$1
count=${2:-30}
seed=${MUTANT_SEED:-maribor-swa}

random_source() { yes "$seed" | head -c 1048576; }

candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT

pick_test() {
  local unit=$1 file=$2 tests word name suffix
  tests=$(grep -ohE 'msw_test,[A-Za-z0-9_]+,' "dv/$unit/tests.mk" | sed 's/^msw_test,//; s/,$//' | xargs)
  for word in $(basename "$file" .sv | sed 's/^msw_//' | tr '_' ' '); do
    for name in $tests; do
      suffix=${name#"${unit}"_}
      if [[ $word == *"$suffix"* ]]; then
        echo "$name"
        return
      fi
    done
  done
  echo "${tests%% *}"
}

grep -v -E '^\s*(#|$)' "$units_file" | while read -r unit fixed_test; do
  for file in $(grep -v -E '^\s*(#|$)' "rtl/$unit/$unit.f" | grep "^rtl/$unit/"); do
    test=${fixed_test:-$(pick_test "$unit" "$file")}
    # one candidate per line and operator; comments and declarations are skipped
    awk -v unit="$unit" -v test="$test" -v file="$file" '
      function emit(class, operator, old, new) {
        printf "%s\t%s\t%d\t%s\t%s\t%s\t%s\t%s\n", unit, file, FNR, class, operator, old, new, test
      }
      {
        code = $0
        sub(/\/\/.*/, "", code)
        if (code ~ /if \(!rst_n\)/) in_reset = 1
        else if (code ~ /else/) in_reset = 0
        if (code ~ /^[ \t]*$/ || code ~ /^[ \t]*(input|output|logic|localparam|parameter|import|typedef|module|function|end|begin)/) next
        # elaboration-time code gives build errors, not faults
        if (code ~ /for \(|\$clog2|\$bits/ || code ~ /if \([!(]*[A-Z][A-Z0-9_]*[ )]/) next
        control = (code ~ /(if \(|case|valid|ready|state|start|done|abort|busy|grant|request|enable|_en\b|_we\b|count|ptr)/)
        class = control ? "control" : "data"
        if (match(code, / == /)) emit(class, "eq_to_ne", " == ", " != ")
        else if (match(code, / != /)) emit(class, "ne_to_eq", " != ", " == ")
        if (match(code, / < /)) emit(class, "lt_to_le", " < ", " <= ")
        if (match(code, / > /)) emit(class, "gt_to_ge", " > ", " >= ")
        if (match(code, / \+ /)) emit(class, "add_to_sub", " + ", " - ")
        if (match(code, / && /)) emit(class, "and_to_or", " && ", " || ")
        else if (match(code, / & /)) emit(class, "and_to_or", " & ", " | ")
        if (match(code, / \| /)) emit(class, "or_to_and", " | ", " & ")
        if (match(code, /[^0-9a-zA-Z_'"'"'][0-9]+[;)]/)) {
          number = substr(code, RSTART + 1, RLENGTH - 2)
          emit(class, "constant_plus_one", number substr(code, RSTART + RLENGTH - 1, 1), (number + 1) substr(code, RSTART + RLENGTH - 1, 1))
        }
        if (match(code, /\? [A-Za-z0-9_.'"'"'\[\]:+-]+ : [A-Za-z0-9_.'"'"'\[\]:+-]+;/)) {
          arms = substr(code, RSTART + 2, RLENGTH - 3)
          split(arms, arm, " : ")
          emit(class, "swap_mux_arms", "? " arms ";", "? " arm[2] " : " arm[1] ";")
        }
        if (match(code, /if \(.*\) begin/)) {
          condition = substr(code, RSTART + 4, RLENGTH - 11)
          emit("control", "invert_condition", "if (" condition ")", "if (!(" condition "))")
        }
        if (in_reset && code ~ /<= *[^;]+;/) {
          match(code, /[^ \t].*/)
          emit("control", "drop_reset_value", substr(code, RSTART, RLENGTH), "")
        }
      }' "$file"
  done
done > "$candidates"

half=$((count / 2))
printf 'id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n'
{
  grep -P '^[^\t]+\t[^\t]+\t[^\t]+\tcontrol\t' "$candidates" | shuf --random-source=<(random_source) -n "$half"
  grep -P '^[^\t]+\t[^\t]+\t[^\t]+\tdata\t' "$candidates" | shuf --random-source=<(random_source) -n "$((count - half))"
} | awk '{ printf "m%02d\t%s\n", NR, $0 }'
