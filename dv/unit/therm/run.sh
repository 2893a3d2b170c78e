#!/usr/bin/env bash
# Build and run the thermal unit testbench on fixed seeds
root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/unit/therm
exec bash "$root/dv/scripts/unit_tb.sh" therm "${1:-$root/build/unit/therm}" "${SEEDS:-1 7 42}" \
  "$root/rtl/kpc_pkg.sv" \
  "$root/rtl/kpc_sync.sv" \
  "$root/rtl/kpc_therm_prochot.sv" \
  "$root/rtl/kpc_therm.sv" \
  "$here/therm_tb_pkg.sv" \
  "$here/tb_therm.sv"
