#!/usr/bin/env bash
# Build and run the PI loop unit testbench on fixed seeds
root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/unit/pi
exec bash "$root/dv/scripts/unit_tb.sh" pi "${1:-$root/build/unit/pi}" "${SEEDS:-1 2 3}" \
  "$root/rtl/kpc_pkg.sv" \
  "$root/rtl/kpc_pi.sv" \
  "$here/tb_pi.sv"
