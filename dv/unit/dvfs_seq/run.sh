#!/usr/bin/env bash
# Build and run the DVFS sequencer unit testbench on fixed seeds
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/dvfs_seq}
here=$root/dv/unit/dvfs_seq
mkdir -p "$out"
# shellcheck source=dv/scripts/runner_lib.sh
source "$root/dv/scripts/runner_lib.sh"

# Test name, seed and extra arguments, one run per line
runs=(
  "storm 1" "storm 2" "storm 3"
  "reset_mid_raise 4" "reset_mid_raise 5" "reset_mid_raise 11 +HS_TIMEOUT=0"
  "late_ack 12" "late_ack 13"
  "silent_floor 6" "silent_floor 7"
  "table_raise 8"
  "resync 9" "resync 10"
  "fboot_table_raise 14" "fboot_table_raise 15"
  "enable_in_reset 16"
  "resync 17 +PEERS=same_cycle +HS_TIMEOUT=50" "resync 18 +PEERS=mixed"
  "storm 19 +PEERS=same_cycle +HS_TIMEOUT=50" "storm 20 +PEERS=mixed"
  "reset_mid_raise 21 +PEERS=same_cycle"
)

bash "$root/dv/scripts/unit_tb.sh" dvfs_seq "$out" "" \
  "$root/rtl/kpc_pkg.sv" \
  "$root/rtl/kpc_dvfs_fsm.sv" \
  "$root/rtl/kpc_dvfs_seq.sv" \
  "$here/dvfs_seq_tb_pkg.sv" \
  "$here/tb_dvfs_seq.sv" || exit 1

pass=0
fail=0
cpu_seconds "$out/.cpu_times"
cpu_mark=$REPLY
for entry in "${runs[@]}"; do
  read -r name seed extra <<< "$entry"
  log="$out/${name}_${seed}.log"
  echo "run: $name seed $seed"
  rm -f "$out/${name}_${seed}.cov.dat"
  "$out/Vtb_dvfs_seq" +TEST="$name" +SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$out/${name}_${seed}.cov.dat" $extra > "$log" 2>&1
  rc=$?
  cpu_seconds "$out/.cpu_times"
  tail -n 4 "$log" | sed 's/^/  /'
  echo "  $(awk -v a="$REPLY" -v b="$cpu_mark" 'BEGIN { printf "%.1f", a - b }') s CPU"
  cpu_mark=$REPLY
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log"; then
    pass=$((pass + 1))
  else
    echo "  FAILED (exit $rc), log $log"
    fail=$((fail + 1))
  fi
done

echo "dvfs_seq: $pass passed, $fail failed"
if [ $fail -eq 0 ]; then
  echo "TEST PASSED"
  exit 0
fi
echo "TEST FAILED"
exit 1
