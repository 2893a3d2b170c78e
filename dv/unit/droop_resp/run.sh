#!/usr/bin/env bash
# Build and run the droop response unit testbench on fixed seeds
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/droop/resp}
seeds=${SEEDS:-"1 7 42"}
here=$root/dv/unit/droop_resp
mkdir -p "$out"

echo "build: kpc_droop_resp testbench in $out"
verilator --binary --timing --assert -Wno-fatal -j 4 -O2 \
  --x-assign unique --x-initial unique \
  -CFLAGS "-O1 -march=x86-64" \
  -Mdir "$out" -o Vtb_droop_resp --top-module tb_droop_resp \
  "$root/rtl/kpc_pkg.sv" "$root/rtl/kpc_droop_resp.sv" \
  "$here/droop_resp_tb_pkg.sv" "$here/tb_droop_resp.sv" > "$out/build.log" 2>&1 \
  || { tail -n 30 "$out/build.log"; echo "TEST FAILED"; exit 1; }

status=0
for seed in $seeds; do
  echo "run: seed $seed"
  if ! "$out/Vtb_droop_resp" +verilator+seed+"$seed" +verilator+rand+reset+2 | tee "$out/seed_$seed.log"; then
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
