#!/usr/bin/env bash
# Kaimai-PCC layout at the reduced size
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$root/build/pnr}")
shift || true

# Pass further arguments to the flow as variable overrides
overrides=("$@")
num_cores=${NUM_CORES:-3}
flow_target=${KPC_FLOW_TARGET:-all}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"
export TMPDIR=${TMPDIR:-/tmp}

flow_dir=$out/flow
snapshot=$out/rtl_snapshot
flow_log=$out/flow.log
flow_make=(make -f "$FLOW_HOME/Makefile" --no-print-directory
  DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME=kpc_top_pnr WORK_HOME="$flow_dir"
  KPC_RTL_DIR="$snapshot" KPC_PNR_TOP="$snapshot/kpc_top_pnr.sv"
  NUM_CORES="$num_cores" "${overrides[@]}")

# Copy the sources so that edits in progress do not reach the run
echo "pnr: copying rtl/ and the layout top to $snapshot"
rm -rf "$snapshot" "$flow_dir"
mkdir -p "$flow_dir"
cp -r "$root/rtl" "$snapshot"
cp "$root/syn/kpc_top_pnr.sv" "$snapshot/"
revision=$(git -C "$root" rev-parse --short HEAD 2>/dev/null || echo unknown)
if [ -n "$(git -C "$root" status --porcelain -- rtl syn 2>/dev/null)" ]; then
  revision="$revision with uncommitted changes"
fi
echo "pnr: sources at $revision"

# Run the whole flow, synthesis to final report
echo "pnr: running the flow to $flow_target on $num_cores cores, log in $flow_log"
start=$(date +%s)
set +e
(cd "$flow_dir" && "${flow_make[@]}" "$flow_target") 2>&1 | tee "$flow_log" |
  grep --line-buffered -E '^Log +Elapsed|^(Error|ERROR)|^make.*Error'
flow_rc=${PIPESTATUS[0]}
set -e
elapsed=$(($(date +%s) - start))
echo "pnr: flow ended with exit code $flow_rc after $elapsed s"
if [ "$flow_rc" -ne 0 ]; then
  echo "pnr: FAILED, the flow stopped"
  tail -n 30 "$flow_log"
  exit 1
fi

if [ "$flow_target" = synth ]; then
  echo "pnr: netlist in $flow_dir/results/asap7/kpc/base/1_2_yosys.v"
  exit 0
fi

# Time the routed layout per corner and count unrouted nets
echo "pnr: timing the routed layout at each corner"
if ! (cd "$flow_dir" && "${flow_make[@]}" run RUN_SCRIPT="$root/syn/pnr_corners.tcl" \
  RUN_LOG_NAME_STEM=6_corners) > "$out/corners.log" 2>&1; then
  echo "pnr: FAILED, the corner report stopped"
  tail -n 30 "$out/corners.log"
  exit 1
fi
grep '^corners:' "$out/corners.log"

# Check routing, DRC and timing at both corners
exec python3 "$root/syn/pnr_check.py" "$flow_dir"
