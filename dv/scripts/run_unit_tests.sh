#!/usr/bin/env bash
# Build and run every unit testbench (dv/unit/<unit>/run.sh <build dir>), several at a time
set -uo pipefail
out=$1
cpus=$(nproc)
jobs=${UNIT_JOBS:-$cpus}
known=${KNOWN_FAILURES:-dv/tests/known_failures.txt}
mkdir -p "$out"
# shellcheck source=dv/scripts/runner_lib.sh
source "$(dirname "$0")/runner_lib.sh"

# Share the cores between the testbenches that build at once, two compilers each at least
build_jobs=${UNIT_BUILD_JOBS:-$(((cpus + jobs - 1) / jobs))}
[ "$build_jobs" -ge 2 ] || build_jobs=2
export UNIT_BUILD_JOBS=$build_jobs

# Run one unit testbench and leave its verdict in a .result file
run_unit() {
  local script=$1
  local unit
  unit=$(basename "$(dirname "$script")")
  local log="$out/$unit.log"
  local start rc cpu verdict
  start=$(date +%s)
  # Drop the coverage of an earlier run, every run writes its own
  rm -f "$out/$unit"/*.cov.dat
  bash "$script" "$out/$unit" > "$log" 2>&1
  rc=$?
  cpu_seconds "$out/$unit.times"
  cpu=$REPLY
  verdict=fail
  test_passed $rc "$log" && verdict=pass
  echo "$verdict $rc $cpu" > "$out/$unit.result"
  echo "unit test: $unit: $verdict ($(($(date +%s) - start)) s, $cpu s CPU)"
}
export -f run_unit
export out

# Take every unit testbench, or the ones named in UNITS
scripts=()
for script in dv/unit/*/run.sh; do
  [ -e "$script" ] || continue
  unit=$(basename "$(dirname "$script")")
  if [ -n "${UNITS:-}" ] && [[ " $UNITS " != *" $unit "* ]]; then
    continue
  fi
  scripts+=("$script")
done

# Start the testbenches that take longest first, so that the cores are not
# left idle while one long testbench finishes alone. Testbenches not named
# here follow in name order.
longest_first="alloc d2d droop_path droop_resp cur_lim pred_traffic droop_pred therm dvfs_seq pwr_est pi"
ordered=()
for unit in $longest_first; do
  for script in "${scripts[@]}"; do
    [ "$script" = "dv/unit/$unit/run.sh" ] && ordered+=("$script")
  done
done
for script in "${scripts[@]}"; do
  [[ " $longest_first " == *" $(basename "$(dirname "$script")") "* ]] || ordered+=("$script")
done
if [ ${#scripts[@]} -eq 0 ]; then
  echo "run_unit_tests: FAILED, no unit testbench found"
  exit 1
fi
for script in "${scripts[@]}"; do
  rm -f "$out/$(basename "$(dirname "$script")").result"
done
printf '%s\0' "${ordered[@]}" | xargs -0 -n 1 -P "$jobs" bash -c 'run_unit "$0"'

pass=0
fail=0
xfail=0
failed=()
for script in "${scripts[@]}"; do
  unit=$(basename "$(dirname "$script")")
  verdict=fail
  [ -f "$out/$unit.result" ] && read -r verdict _ < "$out/$unit.result"
  if [ "$verdict" = pass ]; then
    pass=$((pass + 1))
  elif [ -f "$known" ] && grep -qE "^unit_${unit}([[:space:]]|$)" "$known"; then
    echo "XFAIL $unit: known failure, see $known"
    xfail=$((xfail + 1))
  else
    echo "FAIL $unit, log $out/$unit.log"
    tail -n 15 "$out/$unit.log" | sed 's/^/    /'
    fail=$((fail + 1))
    failed+=("$unit")
  fi
done

echo "unit tests: $pass passed, $fail failed, $xfail known failures"
[ $fail -eq 0 ] || {
  echo "failed: ${failed[*]}"
  exit 1
}
