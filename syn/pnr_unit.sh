#!/usr/bin/env bash
# Kaimai-PCC layout of one unit of the reduced top
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "$1")
unit=$2
num_cores=${NUM_CORES:-3}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"
export TMPDIR=${TMPDIR:-/tmp}

dir=$out/units/$unit
flow_dir=$dir/flow
check_log=$dir/check.log
flow_make=(make -f "$FLOW_HOME/Makefile" --no-print-directory
  DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$unit" WORK_HOME="$flow_dir"
  KPC_RTL_DIR="$out/rtl_snapshot" KPC_LAYOUT=1 SYNTH_NETLIST_FILES="$dir/$unit.v"
  NUM_CORES="$num_cores")

rm -rf "$dir"
mkdir -p "$flow_dir"
stop() {
  echo "pnr $unit: FAILED, $1" | tee -a "$check_log"
  exit 1
}

# Take the unit's netlist and name it in the check log
netlist=$out/netlists/$unit.v
if [ ! -s "$netlist" ]; then
  stop "no netlist $netlist"
fi
cp "$netlist" "$dir/$unit.v"
echo "pnr $unit: netlist sha256 $(sha256sum "$dir/$unit.v" | cut -d ' ' -f 1)" > "$check_log"

# Floorplan to final report
echo "pnr $unit: running the flow on $num_cores cores, log in $dir/flow.log"
start=$(date +%s)
(cd "$flow_dir" && "${flow_make[@]}" all) > "$dir/flow.log" 2>&1
flow_rc=$?
elapsed=$(($(date +%s) - start))
echo "pnr $unit: flow ended with exit code $flow_rc after $elapsed s" | tee "$dir/time.log"
if [ "$flow_rc" -ne 0 ]; then
  tail -n 20 "$dir/flow.log"
  stop "the flow stopped"
fi

# Time the routed layout per corner and count unrouted nets
if ! (cd "$flow_dir" && "${flow_make[@]}" run RUN_SCRIPT="$root/syn/pnr_corners.tcl" \
  RUN_LOG_NAME_STEM=6_corners) > "$dir/corners.log" 2>&1; then
  tail -n 20 "$dir/corners.log"
  stop "the corner report stopped"
fi

# Check routing, DRC and timing at both corners
result=$(python3 "$root/syn/pnr_check.py" "$flow_dir" 2>&1 | sed "s/^pnr_check:/pnr $unit:/")
check_rc=$?

# Require every RAM macro of the netlist to be placed and timed, and keep
# the verdict on the last line
macros=$(grep -cE "^\s*fakeram7_[0-9x]+ " "$dir/$unit.v" || true)
placed=$(grep -c "^pnr $unit: macro .* placed" <<< "$result" || true)
{
  head -n -1 <<< "$result"
  echo "pnr $unit: $macros RAM macros in the netlist, $placed placed and timed"
  tail -n 1 <<< "$result"
} | tee -a "$check_log"
if [ "$placed" -ne "$macros" ]; then
  stop "$((macros - placed)) RAM macros not placed and timed"
fi
exit "$check_rc"
