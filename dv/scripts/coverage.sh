#!/usr/bin/env bash
# Coverage closure run
# usage: coverage.sh [--report-only] <testbench binary> <build dir>
set -uo pipefail
report_only=0
if [ "${1:-}" = --report-only ]; then
  report_only=1
  shift
fi
bin=$1
build=$2
list=${TOP_LIST:-dv/tests/top_tests.txt}
known=${KNOWN_FAILURES:-dv/tests/known_failures.txt}
top_out=$build/top
unit_out=$build/unit
out=$build/coverage
mkdir -p "$out" "$top_out" "$unit_out"
status=0

# Match a known failure by name, or by name and seed
is_known() {
  [ -f "$known" ] && grep -qE "^$1(/${2:-none})?([[:space:]]|$)" "$known"
}

# Refuse a testbench built without coverage
if ! grep -qs '^VM_COVERAGE = 1' "$(dirname "$bin")"/*_classes.mk; then
  echo "coverage: FAILED, $bin is not a coverage build (build it with COVERAGE=1)"
  exit 1
fi

# List the top-level runs with no verdict newer than the testbench, or a pass without fresh data
# A failed run writes no coverage data, and running it again would only repeat the failure.
: > "$out/rerun_top.txt"
while read -r name seed args; do
  dat="$top_out/${name}_${seed}.cov.dat"
  res="$top_out/${name}_${seed}.result"
  verdict=none
  [ -f "$res" ] && read -r verdict _ < "$res"
  if [ "$verdict" = none ] || [ "$res" -ot "$bin" ] ||
    { [ "$verdict" = pass ] && { [ ! -f "$dat" ] || [ "$dat" -ot "$bin" ]; }; }; then
    echo "$name $seed ${args:-}" >> "$out/rerun_top.txt"
  fi
done < <(grep -vE '^[[:space:]]*(#|$)' "$list")
stale_top=$(wc -l < "$out/rerun_top.txt")

# List the unit testbenches whose data are missing or older than their sources
stale_units=()
for script in dv/unit/*/run.sh; do
  unit=$(basename "$(dirname "$script")")
  dir=$unit_out/$unit
  oldest=$(find "$dir" -name '*.cov.dat' -printf '%T@ %p\n' 2> /dev/null | sort -n | head -n 1 | cut -d' ' -f2-)
  if [ -z "$oldest" ] || [ ! -f "$unit_out/$unit.result" ] ||
    [ -n "$(find rtl dv/unit dv/common dv/scripts/unit_tb.sh dv/scripts/verilator_sim.f dv/scripts/verilator_cov.f \
      dv/coverage/tb_off.vlt -newer "$oldest" -type f -print -quit)" ]; then
    stale_units+=("$unit")
  fi
done

echo "coverage: $stale_top of $(grep -cvE '^[[:space:]]*(#|$)' "$list") top-level runs and ${#stale_units[@]} unit testbenches need a run"

# Rerun the stale ones
if [ $report_only -eq 0 ]; then
  if [ "$stale_top" -gt 0 ]; then
    echo "coverage: running $stale_top top-level tests"
    bash dv/scripts/run_top_tests.sh "$bin" "$out/rerun_top.txt" "$top_out" || status=1
  fi
  if [ ${#stale_units[@]} -gt 0 ]; then
    echo "coverage: running unit testbenches ${stale_units[*]}"
    UNITS="${stale_units[*]}" bash dv/scripts/run_unit_tests.sh "$unit_out" || status=1
  fi
elif [ "$stale_top" -gt 0 ] || [ ${#stale_units[@]} -gt 0 ]; then
  echo "coverage: report only, stale data are reported as they are"
fi

# Name every data file the report must read
manifest=$out/manifest.txt
{
  echo "# kind name data-file state"
  while read -r name seed _; do
    state=run
    is_known "$name" "$seed" && state=known
    echo "top ${name}_${seed} $top_out/${name}_${seed}.cov.dat $state"
  done < <(grep -vE '^[[:space:]]*(#|$)' "$list")
  for script in dv/unit/*/run.sh; do
    unit=$(basename "$(dirname "$script")")
    state=run
    is_known "unit_$unit" && state=known
    found=0
    while read -r dat; do
      echo "unit $unit $dat $state"
      found=1
    done < <(find "$unit_out/$unit" -name '*.cov.dat' 2> /dev/null | sort)
    [ $found -eq 1 ] || echo "unit $unit $unit_out/$unit/none.cov.dat $state"
  done
} > "$manifest"

echo "coverage: merging $(grep -vc '^#' "$manifest") data files"
python3 dv/scripts/coverage_report.py --manifest "$manifest" --out "$out" || status=1
if [ $status -ne 0 ]; then
  echo "coverage: FAILED"
  exit 1
fi
echo "coverage: PASSED"
