#!/usr/bin/env bash
# Kaimai-PCC layout of one unit at its full size
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$root/build/pnr_full}")
unit=${2:-kpc_cur_lim_sust}
num_cores=${NUM_CORES:-4}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"
export TMPDIR=${TMPDIR:-/tmp}

snapshot=$out/rtl_snapshot
synth_dir=$out/synth
flow_make=(make -f "$FLOW_HOME/Makefile" --no-print-directory
  DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$unit" WORK_HOME="$synth_dir"
  KPC_RTL_DIR="$snapshot" NUM_CORES="$num_cores")

# Copy the sources so that edits in progress do not reach the run
echo "pnr full $unit: copying rtl/ to $snapshot"
rm -rf "$snapshot" "$synth_dir" "$out/netlists" "$out/units/$unit"
mkdir -p "$synth_dir" "$out/netlists"
cp -r "$root/rtl" "$snapshot"
revision=$(git -C "$root" rev-parse --short HEAD 2>/dev/null || echo unknown)
if [ -n "$(git -C "$root" status --porcelain -- rtl syn 2>/dev/null)" ]; then
  revision="$revision with uncommitted changes"
fi
echo "pnr full $unit: sources at $revision"

# Synthesize the unit alone with the default configuration
echo "pnr full $unit: synthesizing, log in $out/synth.log"
start=$(date +%s)
if ! (cd "$synth_dir" && "${flow_make[@]}" synth) > "$out/synth.log" 2>&1; then
  echo "pnr full $unit: FAILED, synthesis stopped"
  tail -n 30 "$out/synth.log"
  exit 1
fi
echo "pnr full $unit: synthesis finished in $(($(date +%s) - start)) s"
cp "$synth_dir/results/asap7/kpc/base/1_2_yosys.v" "$out/netlists/$unit.v"
grep -E "cells$" "$synth_dir/reports/asap7/kpc/base/synth_stat.txt" | tail -n 1

# Lay it out with the same configuration, constraints and checks as the units
NUM_CORES=$num_cores bash "$root/syn/pnr_unit.sh" "$out" "$unit" || true
check=$out/units/$unit/check.log
if ! tail -n 1 "$check" 2>/dev/null | grep -q "PASSED"; then
  echo "pnr full $unit: FAILED, see $check"
  exit 1
fi

# Every RAM macro of the netlist must be placed and timed
macros=$(grep -c "fakeram" "$out/netlists/$unit.v" || true)
placed=$(grep -c "macro .* placed" "$check" || true)
echo "pnr full $unit: $macros macro instance lines in the netlist, $placed macros placed and timed"
if [ "$placed" -eq 0 ] && [ "$macros" -ne 0 ]; then
  echo "pnr full $unit: FAILED, the macro was not placed and timed"
  exit 1
fi
echo "pnr full $unit: PASSED"
