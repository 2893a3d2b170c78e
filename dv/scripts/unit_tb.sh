#!/usr/bin/env bash
# Build a unit testbench tb_<name> and run it on each seed
# usage: unit_tb.sh <name> <build dir> "<seeds>" <source files...>
# With an empty seed list the testbench is only built.
set -uo pipefail
name=$1
out=$2
seeds=$3
shift 3
mkdir -p "$out"
out=$(cd "$out" && pwd)
root=$(cd "$(dirname "$0")/../.." && pwd)
# shellcheck source=dv/scripts/runner_lib.sh
source "$root/dv/scripts/runner_lib.sh"

# Skip this testbench once an earlier one of the same unit has failed, if
# UNIT_FAILED names a marker file. The mutant run needs only the first
# failure of a unit.
if [ -n "${UNIT_FAILED:-}" ] && [ -e "$UNIT_FAILED" ]; then
  echo "skip: tb_$name, an earlier testbench of this unit failed"
  echo "TEST FAILED"
  exit 1
fi
mark_failed() {
  if [ -n "${UNIT_FAILED:-}" ]; then
    touch "$UNIT_FAILED"
  fi
}

# Name the sources relative to the tree, so that the generated C++ does not
# depend on where the tree is and ccache can share objects between the
# mutant copies
args=()
for arg in "$@"; do
  arg=${arg/#"$root"\//}
  args+=("${arg/#+incdir+"$root"\//+incdir+}")
done

# Testbenches built with their loops rolled
rolled="cur_lim droop_pred dvfs_seq pi pwr_est therm"

# Add line, branch and user coverage unless COVERAGE=0
cov_flags=()
if [ "${COVERAGE:-1}" != 0 ]; then
  cov_flags=(-F dv/scripts/verilator_cov.f)
fi

# Keep the loops of the listed testbenches rolled, or of all with
# UNIT_ROLLED=all. Unrolled, their checking loops grow into megabytes of C++
# that take minutes to compile, and the coverage data of the listed ones were
# found the same either way.
roll_flags=()
rolled=${UNIT_ROLLED-$rolled}
if [ "$rolled" = all ] || [[ " $rolled " == *" $name "* ]]; then
  roll_flags=(--unroll-stmts 200)
fi

# Compile each testbench as one C++ file, with its large functions split.
# One file needs no precompiled header and reads the headers once, and the
# split keeps the long initial blocks of the benches, which become C++
# coroutines, cheap to compile. Neither changes what the model computes.
split_flags=(--output-split 0 --output-split-cfuncs 2000)

# Report the CPU time of the children since the last call in REPLY
cpu_mark=0
cpu_step() {
  cpu_seconds "$out/.cpu_times"
  local total=$REPLY
  REPLY=$(awk -v a="$total" -v b="$cpu_mark" 'BEGIN { printf "%.1f", a - b }')
  cpu_mark=$total
}

echo "build: tb_$name in $out"
(cd "$root" && verilator -f dv/scripts/verilator_sim.f "${cov_flags[@]}" "${roll_flags[@]}" \
  "${split_flags[@]}" -j "${UNIT_BUILD_JOBS:-$(nproc)}" -Mdir "$out" -o "Vtb_$name" \
  --top-module "tb_$name" "${args[@]}") > "$out/build.log" 2>&1 ||
  {
    tail -n 30 "$out/build.log"
    mark_failed
    echo "TEST FAILED"
    exit 1
  }
cpu_step
echo "build: $REPLY s CPU, $(cat "$out"/*.cpp "$out"/*.h | wc -c) bytes of C++"
[ -n "$seeds" ] || exit 0

# Run every seed from random initial state
status=0
for seed in $seeds; do
  echo "run: seed $seed"
  log="$out/seed_$seed.log"
  rm -f "$out/seed_$seed.cov.dat"
  "$out/Vtb_$name" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$out/seed_$seed.cov.dat" > "$log" 2>&1
  rc=$?
  cpu_step
  test_passed $rc "$log" || status=1
  grep -v "^- " "$log" | tail -n 3 | sed 's/^/  /'
  echo "  seed $seed: $REPLY s CPU"
done

if [ $status -eq 0 ]; then
  echo "TEST PASSED"
else
  mark_failed
  echo "TEST FAILED"
fi
exit $status
