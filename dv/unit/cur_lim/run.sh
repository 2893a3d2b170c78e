#!/usr/bin/env bash
# Build and run the current-limit unit testbench on fixed seeds
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/limits/cur_lim}
seeds=${SEEDS:-"1 7 42"}
here=$root/dv/unit/cur_lim
mkdir -p "$out"

echo "build: kpc_cur_lim testbench in $out"
verilator --binary --timing --assert -Wno-fatal -j 4 -O2 \
  --x-assign unique --x-initial unique \
  -CFLAGS "-O1 -march=x86-64" \
  -Mdir "$out" -o Vtb_cur_lim --top-module tb_cur_lim \
  "$root/rtl/kpc_pkg.sv" "$root/rtl/kpc_ram_sp.sv" "$root/rtl/kpc_div.sv" \
  "$root/rtl/kpc_cur_lim_rail.sv" "$root/rtl/kpc_cur_lim_sock.sv" "$root/rtl/kpc_cur_lim_sust.sv" \
  "$root/rtl/kpc_cur_lim.sv" "$here/cur_lim_tb_pkg.sv" "$here/tb_cur_lim.sv" > "$out/build.log" 2>&1 \
  || { tail -n 30 "$out/build.log"; echo "TEST FAILED"; exit 1; }

status=0
for seed in $seeds; do
  echo "run: seed $seed"
  if ! "$out/Vtb_cur_lim" +verilator+seed+"$seed" +verilator+rand+reset+2 | tee "$out/seed_$seed.log"; then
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
