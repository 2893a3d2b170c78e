#!/usr/bin/env bash
# Build and run the allocator unit testbench on fixed seeds
root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/unit/alloc
exec bash "$root/dv/scripts/unit_tb.sh" alloc "${1:-$root/build/unit/alloc}" "${SEEDS:-1 7 42}" \
  "$root/rtl/kpc_pkg.sv" \
  "$root/rtl/kpc_alloc_search.sv" \
  "$root/rtl/kpc_alloc_claim.sv" \
  "$root/rtl/kpc_alloc_core.sv" \
  "$root/rtl/kpc_alloc_dom.sv" \
  "$root/rtl/kpc_alloc.sv" \
  "$here/alloc_tb_pkg.sv" \
  "$here/tb_alloc.sv"
