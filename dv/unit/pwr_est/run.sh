#!/usr/bin/env bash
# Build and run the estimator idle unit testbench on fixed seeds
root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/unit/pwr_est
exec bash "$root/dv/scripts/unit_tb.sh" pwr_est "${1:-$root/build/unit/pwr_est}" "${SEEDS:-3 11 29}" \
  "$root/rtl/kpc_pkg.sv" \
  "$root/rtl/kpc_pwr_est_mac.sv" \
  "$root/rtl/kpc_pwr_est_leak.sv" \
  "$root/rtl/kpc_pwr_est_sum.sv" \
  "$root/rtl/kpc_pwr_est.sv" \
  "$here/tb_pwr_est.sv"
