#!/usr/bin/env bash
# Build and run the thermal unit testbench on fixed seeds
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/limits/therm}
seeds=${SEEDS:-"1 7 42"}
here=$root/dv/unit/therm
mkdir -p "$out"

echo "build: kpc_therm testbench in $out"
verilator --binary --timing --assert -Wno-fatal -j 4 -O2 \
  --x-assign unique --x-initial unique \
  -CFLAGS "-O1 -march=x86-64" \
  -Mdir "$out" -o Vtb_therm --top-module tb_therm \
  "$root/rtl/kpc_pkg.sv" "$root/rtl/kpc_sync.sv" "$root/rtl/kpc_therm_prochot.sv" \
  "$root/rtl/kpc_therm.sv" "$here/therm_tb_pkg.sv" "$here/tb_therm.sv" > "$out/build.log" 2>&1 \
  || { tail -n 30 "$out/build.log"; echo "TEST FAILED"; exit 1; }

status=0
for seed in $seeds; do
  echo "run: seed $seed"
  if ! "$out/Vtb_therm" +verilator+seed+"$seed" +verilator+rand+reset+2 | tee "$out/seed_$seed.log"; then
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
