#!/usr/bin/env bash
# usage: scripts/test_summary.sh TEST_DIR "TESTS" "KNOWN_ISSUES"
set -euo pipefail

test_dir=$1
tests=$2
known=" $3 "
passed=0
failed=0

for name in $tests; do
  log=$test_dir/$name/sim.log
  code=$(cat "$test_dir/$name/exit_code" 2>/dev/null || echo missing)
  reason=""
  if [ "$code" != 0 ]; then
    reason="simulator exit $code"
  elif ! grep -q "TEST $name PASS" "$log"; then
    reason="no pass line"
  elif grep -q "FAIL" "$log"; then
    reason="FAIL in log"
  fi

  if [ -z "$reason" ]; then
    passed=$((passed + 1))
    if [[ $known == *" $name "* ]]; then
      echo "PASS $name (listed as a known issue, remove it from the list)"
    else
      echo "PASS $name"
    fi
  elif [[ $known == *" $name "* ]]; then
    echo "KNOWN $name ($reason)"
  else
    failed=$((failed + 1))
    echo "FAIL $name ($reason, see $log)"
    grep -m 3 -E "FAIL|ERROR|Error|error" "$log" 2>/dev/null | sed 's/^/    /' || true
  fi
done

[ -n "${tests// /}" ] || echo "no test ran"
echo "$passed passed, $failed failed"
[ -n "${tests// /}" ] && [ "$failed" -eq 0 ]
