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
  kpc_droop_resp kpc_ramp_lim kpc_droop_fe kpc_cur_lim_sock kpc_cfg_axi
  kpc_cfg_decode"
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

# Synthesize the whole reduced top once, keeping the units as modules
if [ -n "${KPC_PNR_NETLIST:-}" ]; then
  echo "pnr: using the synthesized netlist $KPC_PNR_NETLIST"
  cp "$KPC_PNR_NETLIST" "$netlist"
else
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
fi
if [ "$flow_target" = synth ]; then
  echo "pnr: netlist in $netlist"
  exit 0
fi

# Cut every unit out of the top in one pass, since one Yosys run per unit
# would read the whole netlist once each, at the same time
echo "pnr: cutting ${#units[@]} units out of the top"
rm -rf "$out/cut"
mkdir -p "$out/cut"
{
  echo "read_verilog $netlist"
  echo "design -save top"
  for unit in "${units[@]}"; do
    # The first instance stands for a unit that the top repeats
    module=$(grep -o "^module \\\\$unit\\\$[^ ]*" "$netlist" | sed 's/^module \\//' | sort | head -n 1)
    if [ -z "$module" ]; then
      echo "pnr: FAILED, no module $unit in $netlist" >&2
      exit 1
    fi
    echo "design -load top"
    echo "hierarchy -top \\$module"
    echo "rename \\$module $unit"
    echo "write_verilog -noattr $out/cut/$unit.v"
  done
} > "$out/cut/cut.ys"
if ! yosys -q -l "$out/cut/cut.log" -s "$out/cut/cut.ys" > /dev/null 2>&1; then
  echo "pnr: FAILED, yosys could not cut the units out, see $out/cut/cut.log"
  exit 1
fi

# Lay out each unit from the same configuration and constraints, KPC_PNR_JOBS
# units at a time, each on NUM_CORES threads
echo "pnr: laying out ${#units[@]} units, $jobs at a time"
printf "%s\n" "${units[@]}" |
  NUM_CORES=$num_cores xargs -P "$jobs" -I{} bash "$root/syn/pnr_unit.sh" "$out" {} || true
failed=()
for unit in "${units[@]}"; do
  if ! grep -q "PASSED" "$out/units/$unit/check.log" 2>/dev/null; then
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
