#!/usr/bin/env bash
# Build and run the droop prediction unit testbench on fixed seeds
root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/unit/droop_pred
exec bash "$root/dv/scripts/unit_tb.sh" droop_pred "${1:-$root/build/unit/droop_pred}" "${SEEDS:-1 7 42}" \
  "$root/rtl/kpc_pkg.sv" \
  "$root/dv/common/kpc_bench_pkg.sv" \
  "$root/rtl/kpc_droop_pred.sv" \
  "$here/droop_pred_tb_pkg.sv" \
  "$here/tb_droop_pred.sv"
