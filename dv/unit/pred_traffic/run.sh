#!/usr/bin/env bash
# Build and run the prediction traffic testbench: dispatch lost to prediction under steady traffic
root=$(cd "$(dirname "$0")/../../.." && pwd)
exec bash "$root/dv/scripts/unit_tb.sh" pred_traffic "${1:-$root/build/unit/pred_traffic}" "${SEEDS:-1}" \
  "$root/rtl/kpc_pkg.sv" \
  "$root/rtl/kpc_droop_pred.sv" \
  "$root/rtl/kpc_ramp_lim.sv" \
  "$root/dv/unit/pred_traffic/tb_pred_traffic.sv"
