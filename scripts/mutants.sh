#!/usr/bin/env bash
# usage: scripts/mutants.sh TABLE UNITS WAIVERS
set -euo pipefail

table=$1
units_file=$2
waivers_file=$3
out=build/mutants
wall_limit=${MUTANT_TIMEOUT:-900}
jobs=${JOBS:-$(nproc)}
[ "$jobs" -gt 8 ] && jobs=8

units=$(grep -v -E '^\s*(#|$)' "$units_file" 2>/dev/null | awk '{print $1}' || true)
if [ -z "$units" ]; then
  echo "no unit's mutants are enabled yet (mutants/units.txt is empty)"
  exit 0
fi

rows=$(awk -F'\t' -v units=" $(echo $units) " '
  /^#/ || $1 == "id" || NF < 9 { next }
  index(units, " " $2 " ") { print }' "$table")
if [ -z "$rows" ]; then
  echo "no mutant of the enabled units ($(echo $units)) in $table"
  exit 1
fi

run_one() {
  local id unit file line class operator old new test dir code log
  # tabs would merge around an empty field, so split on a separator that is not white space
  IFS=$'\x1f' read -r id unit file line class operator old new test <<< "${1//$'\t'/$'\x1f'}"
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$dir"

  # one literal replacement on the named line
  if ! OLD=$old NEW=$new LINE=$line awk '
      NR == ENVIRON["LINE"] {
        at = index($0, ENVIRON["OLD"])
        if (at == 0) { bad = 1 }
        else { $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"])) }
      }
      { print }
      END { exit bad }' "$file" > "$dir/$file.mutant"; then
    echo "error" > "$dir/verdict"
    echo "$id: '$old' not found on $file:$line" > "$dir/reason"
    return 0
  fi
  mv "$dir/$file.mutant" "$dir/$file"

  code=0
  timeout "$wall_limit" make --no-print-directory -C "$dir" "build/test/$test/result" > "$dir/make.log" 2>&1 || code=$?
  log=$dir/build/test/$test/sim.log
  if [ "$code" = 124 ] || [ "$(cat "$dir/build/test/$test/exit_code" 2>/dev/null)" = 124 ]; then
    echo "timeout" > "$dir/verdict"
  elif [ "$code" != 0 ] || [ ! -f "$log" ]; then
    echo "error" > "$dir/verdict"
  elif grep -q -E '^[^ ]+:[0-9]+: error:' "$log" && ! grep -q "TEST $test" "$log"; then
    echo "error" > "$dir/verdict"
  elif [ "$(cat "$dir/build/test/$test/exit_code")" = 0 ] && grep -q "TEST $test PASS" "$log" &&
    ! grep -q "FAIL" "$log"; then
    echo "survived" > "$dir/verdict"
  else
    echo "killed" > "$dir/verdict"
  fi
  echo "$id $(cat "$dir/verdict") ($unit $file:$line $operator, $test)"
}
export -f run_one
export out wall_limit

mkdir -p "$out"
printf '%s\n' "$rows" | tr '\n' '\0' | xargs -0 -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

killed=0
survived=0
waived=0
equivalent=0
errors=0
equivalent_file=$(dirname "$waivers_file")/equivalent.txt
while IFS=$'\t' read -r id _; do
  verdict=$(cat "$out/$id/verdict" 2>/dev/null || echo error)
  case $verdict in
    killed) killed=$((killed + 1)) ;;
    survived)
      if grep -q -P "^$id\t\S" "$equivalent_file" 2>/dev/null; then
        equivalent=$((equivalent + 1))
        echo "equivalent $id: $(grep -P "^$id\t" "$equivalent_file" | cut -f2-)"
      elif grep -q -P "^$id\t\S" "$waivers_file" 2>/dev/null; then
        waived=$((waived + 1))
        echo "waived $id: $(grep -P "^$id\t" "$waivers_file" | cut -f2-)"
      else
        survived=$((survived + 1))
        echo "survivor $id"
      fi
      ;;
    *)
      errors=$((errors + 1))
      echo "$verdict $id $(cat "$out/$id/reason" 2>/dev/null || echo "see $out/$id")"
      ;;
  esac
done <<< "$rows"

echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $waived waived, $errors not run to a verdict"
[ "$waived" -le 2 ] || { echo "more than two waivers"; exit 1; }
[ "$survived" -eq 0 ] && [ "$errors" -eq 0 ]
