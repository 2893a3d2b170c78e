#!/usr/bin/env bash
# Kaimai-PCC full-size synthesis and timing
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${1:-$root/build/synth}")
shift || true

# Pass further arguments to the flow as variable overrides, named in the report
overrides=("$@")
num_cores=${NUM_CORES:-4}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"
export TMPDIR=${TMPDIR:-/tmp}

flow_dir=$out/flow
snapshot=$out/rtl_snapshot
report=$out/timing.txt
detail=$out/timing_paths.txt
flow_log=$out/flow.log
flow_make=(make -f "$FLOW_HOME/Makefile" --no-print-directory
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$flow_dir"
  KPC_RTL_DIR="$snapshot" NUM_CORES="$num_cores" "${overrides[@]}")

# Copy the sources so that edits in progress do not reach the run
echo "synth: copying rtl/ to $snapshot"
rm -rf "$snapshot" "$flow_dir" "$report" "$detail"
mkdir -p "$flow_dir"
cp -r "$root/rtl" "$snapshot"
snapshot_time=$(date -u '+%Y-%m-%d %H:%M')
revision=$(git -C "$root" rev-parse --short HEAD 2>/dev/null || echo unknown)
if [ -n "$(git -C "$root" status --porcelain -- rtl 2>/dev/null)" ]; then
  revision="$revision with uncommitted changes"
fi

# Parse the copy as the flow will, with the platform's model of each macro,
# because the flow's log drops the front end's messages
flow_var() {
  (cd "$flow_dir" && "${flow_make[@]}" "print-$1") | sed -n "s/^$1: //p"
}
sources=$(flow_var VERILOG_FILES)
defines=$(flow_var VERILOG_DEFINES)
platform_dir=$(flow_var PLATFORM_DIR)
macro_models=()
for lib in $(flow_var ADDITIONAL_LIBS); do
  model=$platform_dir/verilog/$(basename "$lib" .lib).sv
  if [ -f "$model" ]; then
    macro_models+=("$model")
  fi
done
echo "synth: parsing the copy with slang (defines: ${defines:-none})"
# shellcheck disable=SC2086
if ! slang --top kpc_top -D SYNTHESIS $defines $sources "${macro_models[@]}" \
  > "$out/parse.log" 2>&1; then
  echo "synth: FAILED, the copy of rtl/ does not parse"
  grep -A3 'error:' "$out/parse.log" | head -n 40
  exit 1
fi

# Run the flow's synthesis step
echo "synth: running the flow's synthesis step, log in $flow_log"
start=$(date +%s)
set +e
(cd "$flow_dir" && "${flow_make[@]}" synth) 2>&1 | tee "$flow_log" |
  grep --line-buffered -E '^[0-9]+\. Executing|^(Error|ERROR)|error:'
flow_rc=${PIPESTATUS[0]}
set -e
elapsed=$(($(date +%s) - start))
if [ "$flow_rc" -ne 0 ]; then
  echo "synth: FAILED, the flow stopped with exit code $flow_rc after $elapsed s"
  tail -n 30 "$flow_log"
  exit 1
fi
echo "synth: flow finished in $elapsed s"

results=$(flow_var RESULTS_DIR)
reports=$(flow_var REPORTS_DIR)
libs=$(flow_var WC_LIB_FILES)
netlist=$results/1_2_yosys.v
if [ ! -s "$netlist" ] || [ -z "$libs" ]; then
  echo "synth: FAILED, no netlist at $netlist or no slow-corner Liberty files"
  exit 1
fi

# Write the report header
{
  echo "Kaimai-PCC synthesis timing report"
  echo
  echo "Design       kpc_top, default configuration, sources at $revision"
  echo "Snapshot     $snapshot_time UTC"
  echo "Flow         OpenROAD flow scripts, ASAP7, synthesis step in $elapsed s"
  echo "Overrides    ${overrides[*]:-none}"
  echo "Corner       WC (slow) NLDM Liberty, no wire parasitics, ideal clock"
  echo "Constraints  syn/constraints.sdc, no recovery, removal or synchronized-reset paths"
  echo "Yosys cells  $(awk '/cells$/ {n = $1} END {print n}' "$reports/synth_stat.txt")"
  echo
} > "$report"

# Time the netlist at the slow corner
echo "synth: timing the netlist with OpenSTA"
KPC_NETLIST=$netlist KPC_SDC=$root/syn/constraints.sdc KPC_LIBS=$libs \
  KPC_REPORT=$report KPC_DETAIL=$detail \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" > "$out/sta.log" 2>&1 || {
  echo "synth: FAILED, OpenSTA stopped"
  tail -n 30 "$out/sta.log"
  exit 1
}
grep '^sta:' "$out/sta.log"

# Check that every section was written
for section in "Constraint checks" "Summary" "Worst 20 paths" "Worst path per start and end unit" "Cells per unit"; do
  if ! grep -q "^== $section" "$report"; then
    echo "synth: FAILED, section '$section' is missing from $report"
    exit 1
  fi
done
if [ ! -s "$detail" ]; then
  echo "synth: FAILED, no path detail in $detail"
  exit 1
fi

wns=$(sed -n 's/^Worst setup slack *\(-\{0,1\}[0-9.]*\) ps$/\1/p' "$report")
if [ -z "$wns" ]; then
  echo "synth: FAILED, no worst slack in $report"
  exit 1
fi
echo "synth: report in $report, path detail in $detail"
if awk -v slack="$wns" 'BEGIN {exit !(slack < 0)}'; then
  echo "synth: FAILED, worst setup slack $wns ps at 2500 ps"
  exit 1
fi
echo "synth: PASSED, worst setup slack $wns ps at 2500 ps"
