#!/usr/bin/env bash
# Build and run the current-limit unit testbench on fixed seeds
root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/unit/cur_lim
exec bash "$root/dv/scripts/unit_tb.sh" cur_lim "${1:-$root/build/unit/cur_lim}" "${SEEDS:-1 7 42}" \
  "$root/rtl/kpc_pkg.sv" \
  "$root/rtl/kpc_ram_sp.sv" \
  "$root/dv/tb/macros/fakeram7_model.sv" \
  "$root/dv/tb/macros/fakeram7_64x256.sv" \
  "$root/dv/tb/macros/fakeram7_128x64.sv" \
  "$root/rtl/kpc_div.sv" \
  "$root/rtl/kpc_cur_lim_rail.sv" \
  "$root/rtl/kpc_cur_lim_sock.sv" \
  "$root/rtl/kpc_cur_lim_sust.sv" \
  "$root/rtl/kpc_cur_lim.sv" \
  "$here/cur_lim_tb_pkg.sv" \
  "$here/tb_cur_lim.sv"
