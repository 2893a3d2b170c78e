#!/usr/bin/env bash
# Build and run the droop response unit testbench on fixed seeds
root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/unit/droop_resp
exec bash "$root/dv/scripts/unit_tb.sh" droop_resp "${1:-$root/build/unit/droop_resp}" "${SEEDS:-1 7 42}" \
  "$root/rtl/kpc_pkg.sv" \
  "$root/dv/common/kpc_bench_pkg.sv" \
  "$root/rtl/kpc_droop_resp.sv" \
  "$here/droop_resp_tb_pkg.sv" \
  "$here/tb_droop_resp.sv"
