#!/usr/bin/env bash
# Build and run the PI loop unit testbench on fixed seeds
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/pi}
seeds=${SEEDS:-"1 2 3"}
here=$root/dv/unit/pi
mkdir -p "$out"

echo "build: kpc_pi testbench in $out"
verilator --binary --timing --assert -Wno-fatal -j 4 -O2 \
  --x-assign unique --x-initial unique \
  -CFLAGS "-O1 -march=x86-64" \
  -Mdir "$out" -o Vtb_pi --top-module tb_pi \
  "$root/rtl/kpc_pkg.sv" "$root/rtl/kpc_pi.sv" "$here/tb_pi.sv" > "$out/build.log" 2>&1 \
  || { tail -n 30 "$out/build.log"; echo "TEST FAILED"; exit 1; }

status=0
for seed in $seeds; do
  echo "run: seed $seed"
  "$out/Vtb_pi" +SEED="$seed" +verilator+seed+"$seed" > "$out/seed_$seed.log" 2>&1 || status=1
  grep -v "^- " "$out/seed_$seed.log" | tail -n 3 | sed 's/^/  /'
  grep -q "TEST PASSED" "$out/seed_$seed.log" || status=1
done

if [ $status -eq 0 ]; then
  echo "TEST PASSED"
else
  echo "TEST FAILED"
fi
exit $status
