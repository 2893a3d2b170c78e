#!/usr/bin/env bash
# Build and run every unit testbench (dv/unit/<unit>/run.sh <build dir>)
set -uo pipefail
out=$1
known=${KNOWN_FAILURES:-dv/tests/known_failures.txt}
mkdir -p "$out"

pass=0
fail=0
xfail=0
failed=()
for script in dv/unit/*/run.sh; do
  [ -e "$script" ] || continue
  unit=$(basename "$(dirname "$script")")
  log="$out/$unit.log"
  echo "unit test: $unit"
  bash "$script" "$out/$unit" > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    echo "  PASS"
    pass=$((pass + 1))
  elif [ -f "$known" ] && grep -qE "^unit_${unit}([[:space:]]|$)" "$known"; then
    echo "  XFAIL: known failure, see $known"
    xfail=$((xfail + 1))
  else
    echo "  FAIL (exit $rc), log $log"
    tail -n 15 "$log" | sed 's/^/    /'
    fail=$((fail + 1))
    failed+=("$unit")
  fi
done

echo "unit tests: $pass passed, $fail failed, $xfail known failures"
if [ $((pass + fail + xfail)) -eq 0 ]; then
  echo "run_unit_tests: FAILED, no unit testbench found"
  exit 1
fi
[ $fail -eq 0 ] || { echo "failed: ${failed[*]}"; exit 1; }
