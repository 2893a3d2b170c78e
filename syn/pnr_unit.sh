#!/usr/bin/env bash
# Kaimai-PCC layout of one unit of the reduced top
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "$1")
unit=$2
num_cores=${NUM_CORES:-3}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"
export TMPDIR=${TMPDIR:-/tmp}

netlist=$out/kpc_top_pnr.v
dir=$out/units/$unit
flow_dir=$dir/flow
check_log=$dir/check.log
flow_make=(make -f "$FLOW_HOME/Makefile" --no-print-directory
  DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$unit" WORK_HOME="$flow_dir"
  KPC_RTL_DIR="$out/rtl_snapshot" KPC_LAYOUT=1 SYNTH_NETLIST_FILES="$dir/$unit.v"
  NUM_CORES="$num_cores")

stop() {
  echo "pnr $unit: FAILED, $1" | tee -a "$check_log"
  exit 1
}

# With KPC_PNR_RESUME=1, continue a stopped run from its last finished step
resume=0
if [ "${KPC_PNR_RESUME:-0}" = 1 ] && [ -s "$dir/$unit.v" ] && [ -d "$flow_dir" ]; then
  resume=1
  rm -f "$check_log"
  echo "pnr $unit: resuming the flow in $flow_dir"
else
  rm -rf "$dir"
  mkdir -p "$flow_dir"
fi

# Take the unit as pnr.sh cut it out of the synthesized top, or cut it here
cut=$out/cut/$unit.v
if [ $resume = 1 ]; then
  :
elif [ -s "$cut" ]; then
  echo "pnr $unit: taking $cut"
  cp "$cut" "$dir/$unit.v"
else
  # The first instance stands for a unit that the top repeats
  module=$(grep -o "^module \\\\$unit\\\$[^ ]*" "$netlist" | sed 's/^module \\//' | sort | head -n 1)
  if [ -z "$module" ]; then
    stop "no module $unit in $netlist"
  fi
  echo "pnr $unit: cutting $module out of the top"
  cat > "$dir/extract.ys" <<YOSYS
read_verilog $netlist
hierarchy -top \\$module
rename \\$module $unit
write_verilog -noattr $dir/$unit.v
YOSYS
  if ! yosys -q -l "$dir/extract.log" -s "$dir/extract.ys" > /dev/null 2>&1; then
    stop "yosys could not cut the unit out, see $dir/extract.log"
  fi
fi

# Floorplan to final report
echo "pnr $unit: running the flow on $num_cores cores, log in $dir/flow.log"
start=$(date +%s)
[ $resume = 1 ] || : > "$dir/flow.log"
(cd "$flow_dir" && "${flow_make[@]}" all) >> "$dir/flow.log" 2>&1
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
python3 "$root/syn/pnr_check.py" "$flow_dir" 2>&1 | sed "s/^pnr_check:/pnr $unit:/" | tee "$check_log"
exit "${PIPESTATUS[0]}"
