#!/usr/bin/env bash
# Build and run the RAM wrapper unit testbench on fixed seeds
root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/unit/ram_sp
exec bash "$root/dv/scripts/unit_tb.sh" ram_sp "${1:-$root/build/unit/ram_sp}" "${SEEDS:-1 2}" \
  "$root/rtl/kpc_ram_sp.sv" \
  "$root/dv/tb/macros/fakeram7_model.sv" \
  "$root/dv/tb/macros/fakeram7_64x256.sv" \
  "$root/dv/tb/macros/fakeram7_128x64.sv" \
  "$here/ram_sp_check.sv" \
  "$here/tb_ram_sp.sv"
