#!/usr/bin/env bash
# Build and run the droop path testbench (front ends, response, ramp limiter) on fixed seeds
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/droop/path}
seeds=${SEEDS:-"3 11 29"}
mkdir -p "$out"

echo "build: droop path testbench in $out"
verilator --binary --timing --assert -Wno-fatal -j 4 -O2 \
  --x-assign unique --x-initial unique \
  -CFLAGS "-O1 -march=x86-64" \
  -Mdir "$out" -o Vtb_droop_path --top-module tb_droop_path \
  "$root/rtl/kpc_pkg.sv" "$root/rtl/kpc_droop_fe.sv" "$root/rtl/kpc_droop_resp.sv" \
  "$root/rtl/kpc_ramp_lim.sv" "$root/dv/unit/droop_resp/droop_resp_tb_pkg.sv" \
  "$root/dv/unit/droop_path/droop_path_tb_pkg.sv" "$root/dv/unit/droop_path/tb_droop_path.sv" \
  > "$out/build.log" 2>&1 || { tail -n 30 "$out/build.log"; echo "TEST FAILED"; exit 1; }

status=0
for seed in $seeds; do
  echo "run: seed $seed"
  if ! "$out/Vtb_droop_path" +verilator+seed+"$seed" +verilator+rand+reset+2 | tee "$out/seed_$seed.log"; then
    status=1
  fi
  grep -q "TEST PASSED" "$out/seed_$seed.log" || status=1
done

if [ $status -eq 0 ]; then
  echo "TEST PASSED"
else
  echo "TEST FAILED"
fi
exit $status
