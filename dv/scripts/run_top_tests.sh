#!/usr/bin/env bash
# Run the top-level tests of a test list against one testbench binary, several at a time
set -uo pipefail
bin=$1
list=$2
out=$3
jobs=${TEST_JOBS:-$(nproc)}
known=${KNOWN_FAILURES:-dv/tests/known_failures.txt}
mkdir -p "$out"
# shellcheck source=dv/scripts/runner_lib.sh
source "$(dirname "$0")/runner_lib.sh"

if [ ! -x "$bin" ]; then
  echo "run_top_tests: FAILED, no testbench binary at $bin"
  exit 1
fi

# Run one test line and leave its verdict in a .result file
run_one() {
  local name=$1 seed=$2 args=$3
  local log="$out/${name}_${seed}.log"
  local cov="$out/${name}_${seed}.cov.dat"
  args=${args//@OUT@/$out}
  local start rc secs cpu verdict
  start=$(date +%s)
  # Drop the coverage of an earlier run, a coverage build writes it anew
  rm -f "$cov"
  # shellcheck disable=SC2086
  "$bin" +TEST="$name" +SEED="$seed" +verilator+coverage+file+"$cov" $args > "$log" 2>&1
  rc=$?
  secs=$(($(date +%s) - start))
  cpu_seconds "$out/${name}_${seed}.times"
  cpu=$REPLY
  verdict=fail
  test_passed $rc "$log" && verdict=pass
  echo "$verdict $rc $secs $cpu" > "$out/${name}_${seed}.result"
  echo "test: $name seed $seed: $verdict ($secs s, $cpu s CPU)"
}
export -f run_one
export bin out

# Start every listed test, at most $jobs at once, those with a cycle budget
# of 500,000 or more first and the largest first, so that the longest runs
# do not finish alone at the end
grep -vE '^[[:space:]]*(#|$)' "$list" |
  awk '{
    budget = 0
    if (match($0, /\+MAX_CYCLES=[0-9]+/)) budget = substr($0, RSTART + 12, RLENGTH - 12) + 0
    printf "%d\t%06d\t%s\n", (budget >= 500000 ? budget : 0), NR, $0
  }' | sort -t$'\t' -k1,1nr -k2,2n | cut -f3- |
  while read -r name seed args; do
    rm -f "$out/${name}_${seed}.result"
    printf '%s\0%s\0%s\0' "$name" "$seed" "${args:-}"
  done |
  xargs -0 -n 3 -P "$jobs" bash -c 'run_one "$0" "$1" "$2"'

# Collect the verdicts in list order
pass=0
fail=0
xfail=0
xpass=0
cpu_total=0
failed=()
while read -r name seed _; do
  res="$out/${name}_${seed}.result"
  log="$out/${name}_${seed}.log"
  verdict=fail
  cpu=0
  [ -f "$res" ] && read -r verdict _ _ cpu < "$res"
  cpu_total=$(awk -v a="$cpu_total" -v b="${cpu:-0}" 'BEGIN { printf "%.1f", a + b }')
  expected_fail=0
  if [ -f "$known" ] && grep -qE "^${name}(/${seed})?([[:space:]]|$)" "$known"; then
    expected_fail=1
  fi
  if [ "$verdict" = pass ] && [ $expected_fail -eq 0 ]; then
    pass=$((pass + 1))
  elif [ "$verdict" = pass ]; then
    echo "XPASS $name seed $seed: listed as a known failure but passed, update $known"
    xpass=$((xpass + 1))
  elif [ $expected_fail -eq 1 ]; then
    echo "XFAIL $name seed $seed: known failure, see $known"
    xfail=$((xfail + 1))
  else
    echo "FAIL $name seed $seed, log $log"
    tail -n 15 "$log" 2> /dev/null | sed 's/^/    /'
    fail=$((fail + 1))
    failed+=("$name/$seed")
  fi
done < <(grep -vE '^[[:space:]]*(#|$)' "$list")

echo "top-level tests: $pass passed, $fail failed, $xfail known failures, $xpass unexpected passes, $cpu_total s CPU"
if [ $((pass + fail + xfail + xpass)) -eq 0 ]; then
  echo "run_top_tests: FAILED, no test ran"
  exit 1
fi
[ $fail -eq 0 ] || {
  echo "failed: ${failed[*]}"
  exit 1
}
