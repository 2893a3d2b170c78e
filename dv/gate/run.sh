#!/usr/bin/env bash
# Kaimai-PCC gate-level simulation in Icarus
set -euo pipefail

netlist=$1
out=$2
mode=$3
root=$(cd "$(dirname "$0")/../.." && pwd)
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
time_limit=${GATE_TIMEOUT:-4h}

if [ ! -s "$netlist" ]; then
  echo "gate: FAILED, no netlist at $netlist"
  exit 1
fi
case $mode in
  reset) plusargs=() ;;
  smoke) plusargs=(+smoke) ;;
  throttle) plusargs=(+throttle) ;;
  *)
    echo "gate: FAILED, unknown mode $mode"
    exit 1
    ;;
esac
mkdir -p "$out"

# Compile the netlist with the platform's cell models and the macro model
echo "gate: compiling $netlist"
models=("$cells"/*RVT*.v "$cells/empty.v")
iverilog -g2012 -o "$out/sim_$mode" -s kpc_gate_tb \
  "$root/dv/gate/kpc_gate_tb.sv" $(sed "s|^|$root/|" "$root/dv/tb/kpc_macros.f") \
  "$netlist" "${models[@]}" > "$out/compile_$mode.log" 2>&1 || {
  echo "gate: FAILED, Icarus did not compile the netlist"
  tail -n 30 "$out/compile_$mode.log"
  exit 1
}

# Run under a wall-clock limit and require the testbench's own verdict
echo "gate: running ($mode), log in $out/sim_$mode.log, limit $time_limit"
start=$(date +%s)
set +e
timeout "$time_limit" stdbuf -oL vvp -n "$out/sim_$mode" "${plusargs[@]}" 2>&1 |
  tee "$out/sim_$mode.log" | grep --line-buffered '^gate:'
status=${PIPESTATUS[0]}
set -e
echo "gate: simulation took $(($(date +%s) - start)) s"
if [ "$status" -eq 124 ]; then
  echo "gate: FAILED, the simulation ran past $time_limit"
  exit 1
fi
if ! grep -q '^gate: PASSED' "$out/sim_$mode.log" || grep -q '^gate: ERROR' "$out/sim_$mode.log"; then
  echo "gate: FAILED"
  exit 1
fi
