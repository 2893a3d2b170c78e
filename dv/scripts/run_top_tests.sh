#!/usr/bin/env bash
# Run the top-level tests listed in a test list against one testbench binary
set -uo pipefail
bin=$1
list=$2
out=$3
known=${KNOWN_FAILURES:-dv/tests/known_failures.txt}
mkdir -p "$out"

if [ ! -x "$bin" ]; then
  echo "run_top_tests: FAILED, no testbench binary at $bin"
  exit 1
fi

pass=0
fail=0
xfail=0
xpass=0
failed=()
while read -r name seed args; do
  # Skip blank lines and comments
  [[ -z "${name}" || "${name}" == \#* ]] && continue
  log="$out/${name}_${seed}.log"
  # Trace files go to the output folder
  args=${args//@OUT@/$out}
  echo "test: $name seed $seed"
  start=$(date +%s)
  "$bin" +TEST="$name" +SEED="$seed" ${args:-} > "$log" 2>&1
  rc=$?
  secs=$(( $(date +%s) - start ))
  ok=0
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    ok=1
  fi
  expected_fail=0
  if [ -f "$known" ] && grep -qE "^${name}([[:space:]]|$)" "$known"; then
    expected_fail=1
  fi
  if [ $ok -eq 1 ] && [ $expected_fail -eq 0 ]; then
    echo "  PASS ($secs s)"
    pass=$((pass + 1))
  elif [ $ok -eq 1 ]; then
    echo "  XPASS ($secs s): listed as a known failure but passed, update $known"
    xpass=$((xpass + 1))
  elif [ $expected_fail -eq 1 ]; then
    echo "  XFAIL ($secs s): known failure, see $known"
    tail -n 3 "$log" | sed 's/^/    /'
    xfail=$((xfail + 1))
  else
    echo "  FAIL ($secs s, exit $rc), log $log"
    tail -n 15 "$log" | sed 's/^/    /'
    fail=$((fail + 1))
    failed+=("$name")
  fi
done < "$list"

echo "top-level tests: $pass passed, $fail failed, $xfail known failures, $xpass unexpected passes"
if [ $((pass + fail + xfail + xpass)) -eq 0 ]; then
  echo "run_top_tests: FAILED, no test ran"
  exit 1
fi
[ $fail -eq 0 ] || { echo "failed: ${failed[*]}"; exit 1; }
