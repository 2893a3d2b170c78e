#!/usr/bin/env bash
# Build and run the droop path (front ends, response, ramp limiter) unit testbench on fixed seeds
root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/unit/droop_path
exec bash "$root/dv/scripts/unit_tb.sh" droop_path "${1:-$root/build/unit/droop_path}" "${SEEDS:-3 11 29}" \
  "$root/rtl/kpc_pkg.sv" \
  "$root/rtl/kpc_droop_fe.sv" \
  "$root/rtl/kpc_droop_resp.sv" \
  "$root/rtl/kpc_ramp_lim.sv" \
  "$root/dv/common/kpc_bench_pkg.sv" \
  "$root/dv/unit/droop_resp/droop_resp_tb_pkg.sv" \
  "$here/droop_path_tb_pkg.sv" \
  "$here/tb_droop_path.sv"
