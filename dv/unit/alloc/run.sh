#!/usr/bin/env bash
# Build and run the allocator unit testbench on fixed seeds
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/alloc}
seeds=${SEEDS:-"1 7 42"}
here=$root/dv/unit/alloc
mkdir -p "$out"

echo "build: kpc_alloc testbench in $out"
verilator --binary --timing --assert -Wno-fatal -j 4 -O2 \
  --x-assign unique --x-initial unique \
  -CFLAGS "-O1 -march=x86-64" \
  -Mdir "$out/obj" -o Vtb_alloc --top-module tb_alloc \
  "$root/rtl/kpc_pkg.sv" "$root/rtl/kpc_alloc_search.sv" "$root/rtl/kpc_alloc_claim.sv" \
  "$root/rtl/kpc_alloc_core.sv" "$root/rtl/kpc_alloc_dom.sv" "$root/rtl/kpc_alloc.sv" \
  "$here/alloc_tb_pkg.sv" "$here/tb_alloc.sv" > "$out/build.log" 2>&1 \
  || { tail -n 30 "$out/build.log"; echo "TEST FAILED"; exit 1; }

status=0
for seed in $seeds; do
  echo "run: seed $seed"
  if ! "$out/obj/Vtb_alloc" +verilator+seed+"$seed" +verilator+rand+reset+2 | tee "$out/seed_$seed.log"; then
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
