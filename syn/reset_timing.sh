#!/usr/bin/env bash
# Kaimai-PCC reset tree timing of the reduced top
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$(realpath -m "${1:?usage: reset_timing.sh <netlist> [output folder]}")
out=$(realpath -m "${2:-$root/build/reset_timing}")
num_cores=${NUM_CORES:-2}
minutes=${KPC_RESET_MINUTES:-90}
reuse=${KPC_RESET_REUSE:-0}
free_gb=${KPC_RESET_FREE_GB:-$([ "$reuse" = 1 ] && echo 4 || echo 12)}
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"
export TMPDIR=${TMPDIR:-/tmp}

flow_dir=$out/flow
report=$out/reset_timing.rpt
detail=$out/reset_paths.rpt
flow_make=(make -f "$FLOW_HOME/Makefile" --no-print-directory
  DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME=kpc_top_pnr WORK_HOME="$flow_dir"
  KPC_LAYOUT=1 SYNTH_NETLIST_FILES="$out/kpc_top_pnr.v" NUM_CORES="$num_cores")

stop() {
  echo "reset_timing: $1"
  echo "reset_timing: FAIL"
  exit 1
}

# Print wall time and peak memory from a /usr/bin/time -v record
usage_of() {
  awk -F': ' '/Elapsed \(wall clock\)/ {wall = $2} /Maximum resident set size/ {rss = $2}
    END {printf "wall %s, peak %.2f GB\n", wall, rss / 1048576}' "$1"
}

# Take the netlist
if [ ! -s "$netlist" ]; then
  stop "no netlist $netlist"
fi
if ! grep -q "^module kpc_top_pnr" "$netlist"; then
  stop "$netlist has no module kpc_top_pnr"
fi

# Start only with the memory that the run needs
available_kb=$(awk '/^MemAvailable:/ {print $2}' /proc/meminfo)
available_gb=$((available_kb / 1048576))
echo "reset_timing: $available_gb GB available, $free_gb GB needed"
if [ "$available_gb" -lt "$free_gb" ]; then
  stop "not enough memory to start"
fi

start=$(date +%s)
deadline=$((start + minutes * 60))

# Reuse the clock tree of an earlier run on the same netlist, to rerun the timing alone
cts_odb=$flow_dir/results/asap7/kpc/base/4_cts.odb
if [ "$reuse" = 1 ]; then
  if ! cmp -s "$netlist" "$out/kpc_top_pnr.v" || [ ! -s "$cts_odb" ]; then
    stop "no clock tree of this netlist in $flow_dir to reuse"
  fi
  echo "reset_timing: reusing $cts_odb"
else
  rm -rf "$out"
  mkdir -p "$flow_dir"
  cp "$netlist" "$out/kpc_top_pnr.v"
fi
echo "reset_timing: netlist $netlist, sha256 $(sha256sum "$out/kpc_top_pnr.v" | cut -d ' ' -f 1)"

# Run the flow from floorplan to clock tree, listing each step as it ends
if [ "$reuse" != 1 ]; then
  echo "reset_timing: floorplan to clock tree on $num_cores threads, log in $out/flow.log"
  echo "reset_timing:   step                        s  peak MB"
  (cd "$flow_dir" && /usr/bin/time -v -o "$out/flow.time" \
    timeout "$((minutes * 60))" "${flow_make[@]}" cts) 2>&1 | tee "$out/flow.log" |
    while read -r step seconds peak rest; do
      if [[ "$step" =~ ^[0-9]_[0-9a-z_]+$ && "$seconds" =~ ^[0-9]+$ && "$peak" =~ ^[0-9]+$ ]]; then
        printf "reset_timing:   %-24s %5s %8s\n" "$step" "$seconds" "$peak"
      fi
    done
  flow_rc=${PIPESTATUS[0]}
  echo "reset_timing: flow $(usage_of "$out/flow.time")"
  if [ "$flow_rc" -eq 124 ]; then
    stop "the flow did not finish within $minutes min"
  fi
  if [ "$flow_rc" -ne 0 ]; then
    tail -n 20 "$out/flow.log"
    stop "the flow stopped with exit code $flow_rc"
  fi
fi

# Name what the floorplan removed as dead logic, since it is not timed
removed=$(grep -hoE "Removed [0-9]+ unused instances" "$flow_dir"/logs/asap7/kpc/base/2_1_floorplan.log 2>/dev/null)
echo "reset_timing: floorplan: ${removed:-no dead logic removed}"

# Time the reset tree at both corners in what is left of the time limit
remaining=$((deadline - $(date +%s)))
if [ "$remaining" -le 0 ]; then
  stop "no time left for timing within $minutes min"
fi
rm -f "$report" "$detail"
echo "reset_timing: timing the reset tree, log in $out/timing.log"
(cd "$flow_dir" && KPC_RESET_REPORT="$report" KPC_RESET_DETAIL="$detail" \
  /usr/bin/time -v -o "$out/timing.time" timeout "$remaining" \
  "${flow_make[@]}" run RUN_SCRIPT="$root/syn/reset_timing.tcl" \
  RUN_LOG_NAME_STEM=5_reset_timing) 2>&1 | tee "$out/timing.log" |
  while read -r line; do
    if [[ "$line" == "reset_timing: "* ]]; then
      echo "reset_timing:   ${line#reset_timing: }"
    fi
  done
timing_rc=${PIPESTATUS[0]}
echo "reset_timing: timing $(usage_of "$out/timing.time")"
echo "reset_timing: $(($(date +%s) - start)) s in all"
if [ "$timing_rc" -eq 124 ]; then
  stop "timing did not finish within $minutes min"
fi
if [ "$timing_rc" -ne 0 ]; then
  tail -n 20 "$out/timing.log"
  stop "timing stopped with exit code $timing_rc"
fi
if ! grep -q "^reset_timing_report complete" "$report" 2>/dev/null; then
  stop "the report $report is missing or incomplete"
fi

# Read a count from the report
count_of() {
  awk -v key="$1" '$1 == key {print $2}' "$report"
}

# Check the tree and that every reset pin is timed from the synchronizer
failed=0
for key in reset_sinks sinks_through_tree tree_buffers tree_inverters tree_depth untimed_checks; do
  value=$(count_of "$key")
  if ! [[ "$value" =~ ^[0-9]+$ ]]; then
    echo "reset_timing: no number for $key"
    failed=1
  fi
done
sinks=$(count_of reset_sinks)
untimed=$(count_of untimed_checks)
if [ "${sinks:-0}" = 0 ]; then
  echo "reset_timing: no reset sink found"
  failed=1
fi
if [ "${untimed:-1}" != 0 ]; then
  echo "reset_timing: $untimed recovery or removal checks of reset pins are not timed from the synchronizer"
  failed=1
fi
echo "reset_timing: $sinks reset sinks, $(count_of sinks_through_tree) through buffers and inverters alone," \
  "$(count_of tree_buffers) buffers and $(count_of tree_inverters) inverters, depth $(count_of tree_depth)"

# Check every slack at both corners
for corner in WC BC; do
  for check in recovery removal setup hold output_setup output_hold; do
    row=$(awk -v corner="$corner" -v check="$check" \
      '$1 == "slack" && $2 == corner && $3 == check' "$report")
    slack=$(awk '{print $4}' <<< "$row")
    endpoints=$(awk '{print $5}' <<< "$row")
    endpoint=$(awk '{print $6}' <<< "$row")
    if ! [[ "$slack" =~ ^-?[0-9]+\.[0-9]+$ ]] || ! [[ "$endpoints" =~ ^[1-9][0-9]*$ ]]; then
      echo "reset_timing: no slack or endpoint count for $corner $check"
      failed=1
      continue
    fi
    verdict=met
    if awk -v slack="$slack" 'BEGIN {exit !(slack < 0)}'; then
      verdict=VIOLATED
      failed=1
    fi
    printf "reset_timing: %-3s %-13s %9s ps over %6d endpoints, worst %s (%s)\n" \
      "$corner" "$check" "$slack" "$endpoints" "$endpoint" "$verdict"
  done
done

echo "reset_timing: report in $report, worst paths in $detail"
if [ "$failed" -ne 0 ]; then
  echo "reset_timing: FAIL"
  exit 1
fi
echo "reset_timing: PASS"
