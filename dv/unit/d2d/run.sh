#!/usr/bin/env bash
# Build and run the die-to-die exchange unit testbench on fixed seeds
root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/unit/d2d

# Take every file of the exchange unit, whatever its split into modules
units=()
for file in "$root"/rtl/kpc_d2d*.sv; do
  units+=("$file")
done

exec bash "$root/dv/scripts/unit_tb.sh" d2d "${1:-$root/build/unit/d2d}" "${SEEDS:-1 7 42}" \
  "+incdir+$here" \
  "$root/rtl/kpc_pkg.sv" \
  "$root/rtl/kpc_div.sv" \
  "${units[@]}" \
  "$root/dv/common/kpc_bench_pkg.sv" \
  "$here/d2d_tb_pkg.sv" \
  "$here/tb_d2d.sv"
