#!/usr/bin/env bash
# Build and run the allocator unit testbenches on fixed seeds, at full and reduced size and
# behind the sustained current limit
root=$(cd "$(dirname "$0")/../../.." && pwd)
here=$root/dv/unit/alloc
out=${1:-$root/build/unit/alloc}
sources=(
  "$root/rtl/kpc_pkg.sv"
  "$root/rtl/kpc_alloc_search.sv"
  "$root/rtl/kpc_alloc_claim.sv"
  "$root/rtl/kpc_alloc_core.sv"
  "$root/rtl/kpc_alloc_dom.sv"
  "$root/rtl/kpc_alloc.sv"
  "$here/alloc_tb_pkg.sv"
  "$here/tb_alloc.sv"
)

echo "alloc: full size"
bash "$root/dv/scripts/unit_tb.sh" alloc "$out/full" "${SEEDS:-1 7 42}" "${sources[@]}"
full=$?
echo "alloc: reduced size"
bash "$root/dv/scripts/unit_tb.sh" alloc "$out/reduced" "${SEEDS:-1 7 42}" \
  +define+ALLOC_REDUCED "${sources[@]}"
reduced=$?
echo "alloc: behind the sustained current limit"
bash "$root/dv/scripts/unit_tb.sh" alloc_sust "$out/sust" "${SEEDS:-1 7 42}" \
  "$root/rtl/kpc_pkg.sv" \
  "$root/rtl/kpc_ram_sp.sv" \
  "$root/dv/tb/macros/fakeram7_model.sv" \
  "$root/dv/tb/macros/fakeram7_64x256.sv" \
  "$root/dv/tb/macros/fakeram7_128x64.sv" \
  "$root/rtl/kpc_div.sv" \
  "$root/rtl/kpc_cur_lim_sust.sv" \
  "${sources[@]:1:5}" \
  "$here/tb_alloc_sust.sv"
sust=$?

# Give one verdict for all three
if [ $full -eq 0 ] && [ $reduced -eq 0 ] && [ $sust -eq 0 ]; then
  echo "TEST PASSED"
  exit 0
fi
echo "TEST FAILED"
exit 1
