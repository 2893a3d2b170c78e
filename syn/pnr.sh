#!/usr/bin/env bash
# Kaimai-PCC layout at the reduced size, unit by unit
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$root/build/pnr}")
num_cores=${NUM_CORES:-3}
jobs=${KPC_PNR_JOBS:-1}
flow_target=${KPC_FLOW_TARGET:-all}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"
export TMPDIR=${TMPDIR:-/tmp}

# Units of kpc_top_pnr that synthesis keeps as modules, each laid out with
# the modules below it. kpc_cur_lim and kpc_cfg are thin and dissolve into
# the top, so their parts are listed. The largest come first, so that they
# start first when fewer jobs than units run at a time.
default_units="kpc_pwr_est kpc_telem kpc_cur_lim_sust kpc_alloc kpc_cfg_tables
  kpc_cur_lim_rail kpc_dvfs_seq kpc_pi kpc_cfg_regs kpc_cfg_read kpc_therm
  kpc_d2d kpc_droop_resp kpc_droop_pred kpc_ramp_lim kpc_droop_fe kpc_cur_lim_sock
  kpc_cfg_axi kpc_cfg_decode"
read -r -a units <<< "$(echo ${KPC_PNR_UNITS:-$default_units})"

synth_dir=$out/synth
snapshot=$out/rtl_snapshot
netlist=$out/kpc_top_pnr.v
flow_make=(make -f "$FLOW_HOME/Makefile" --no-print-directory
  DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME=kpc_top_pnr WORK_HOME="$synth_dir"
  KPC_RTL_DIR="$snapshot" KPC_PNR_TOP="$snapshot/kpc_top_pnr.sv" NUM_CORES="$num_cores")

# Copy the sources so that edits in progress do not reach the run
echo "pnr: copying rtl/ and the layout top to $snapshot"
rm -rf "$snapshot" "$synth_dir" "$netlist"
mkdir -p "$synth_dir"
cp -r "$root/rtl" "$snapshot"
cp "$root/syn/kpc_top_pnr.sv" "$snapshot/"
revision=$(git -C "$root" rev-parse --short HEAD 2>/dev/null || echo unknown)
if [ -n "$(git -C "$root" status --porcelain -- rtl syn 2>/dev/null)" ]; then
  revision="$revision with uncommitted changes"
fi
echo "pnr: sources at $revision"

# Synthesize the whole reduced top for the gate-level tests
if [ "$flow_target" = synth ]; then
  echo "pnr: synthesizing kpc_top_pnr on $num_cores cores, log in $out/synth.log"
  start=$(date +%s)
  if ! (cd "$synth_dir" && "${flow_make[@]}" synth) > "$out/synth.log" 2>&1; then
    echo "pnr: FAILED, synthesis stopped"
    tail -n 30 "$out/synth.log"
    exit 1
  fi
  echo "pnr: synthesis finished in $(($(date +%s) - start)) s"
  cp "$synth_dir/results/asap7/kpc/base/1_2_yosys.v" "$netlist"
  grep -E "cells$" "$synth_dir/reports/asap7/kpc/base/synth_stat.txt" | tail -n 1
  echo "pnr: netlist in $netlist"
  exit 0
fi

# Elaborate the top once and synthesize every unit on its own from its part
# of it, so that a unit's netlist changes only with its own RTL and the package
echo "pnr: elaborating kpc_top_pnr, log in $out/elaborate.log"
if ! (cd "$synth_dir" && "${flow_make[@]}" SYNTH_REPEATABLE_BUILD=1 do-yosys-canonicalize) \
  > "$out/elaborate.log" 2>&1; then
  echo "pnr: FAILED, elaboration stopped"
  tail -n 30 "$out/elaborate.log"
  exit 1
fi
echo "pnr: synthesizing ${#units[@]} units, $jobs at a time"
rm -rf "$out/netlists" "$out/synth_units"
printf "%s\n" "${units[@]}" | xargs -P "$jobs" -I{} bash "$root/syn/synth_unit.sh" "$out" {} || true
failed=()
for unit in "${units[@]}"; do
  if ! grep -q "PASSED" "$out/synth_units/$unit/status.log" 2>/dev/null; then
    failed+=("$unit")
  fi
done
if [ ${#failed[@]} -ne 0 ]; then
  echo "pnr: FAILED, synthesis of ${#failed[@]} of ${#units[@]} units: ${failed[*]}"
  exit 1
fi

# List every netlist with its cells, time and SHA-256
summary=$out/netlists/summary.txt
{
  echo "Kaimai-PCC unit netlists, sources at $revision"
  printf "%-18s %7s %5s  %s\n" unit cells s sha256
  for unit in "${units[@]}"; do
    printf "%-18s %7s %5s  %s\n" "$unit" $(cat "$out/synth_units/$unit/result.txt")
  done
} > "$summary"
echo "pnr: netlists in $out/netlists"
cat "$summary"
if [ "$flow_target" = synth-units ]; then
  exit 0
fi

# Lay out each unit from the same configuration and constraints, KPC_PNR_JOBS
# units at a time, each on NUM_CORES threads
echo "pnr: laying out ${#units[@]} units, $jobs at a time"
printf "%s\n" "${units[@]}" |
  NUM_CORES=$num_cores xargs -P "$jobs" -I{} bash "$root/syn/pnr_unit.sh" "$out" {} || true
failed=()
for unit in "${units[@]}"; do
  if ! tail -n 1 "$out/units/$unit/check.log" 2>/dev/null | grep -q "PASSED"; then
    failed+=("$unit")
  fi
done

# Summarize every unit's check
echo "pnr: summary"
for unit in "${units[@]}"; do
  printf "pnr:   %-18s %s\n" "$unit" "$(tail -n 1 "$out/units/$unit/check.log" 2>/dev/null || echo "no check")"
done
if [ ${#failed[@]} -ne 0 ]; then
  echo "pnr: FAILED, ${#failed[@]} of ${#units[@]} units: ${failed[*]}"
  exit 1
fi
echo "pnr: PASSED, all ${#units[@]} units"
