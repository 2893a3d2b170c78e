#!/usr/bin/env bash
# Kaimai-PCC synthesis of one unit of the reduced top
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "$1")
unit=$2
: "${FLOW_HOME:?FLOW_HOME must name the OpenROAD-flow-scripts flow folder}"
export TMPDIR=${TMPDIR:-/tmp}

top_rtlil=$out/synth/results/asap7/kpc/base/1_1_yosys_canonicalize.rtlil
dir=$out/synth_units/$unit
flow_dir=$dir/flow
results=$flow_dir/results/asap7/kpc/base
netlist=$out/netlists/$unit.v
status=$dir/status.log
flow_make=(make -f "$FLOW_HOME/Makefile" --no-print-directory
  DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$unit" WORK_HOME="$flow_dir"
  KPC_RTL_DIR="$out/rtl_snapshot" SYNTH_REPEATABLE_BUILD=1 NUM_CORES=1)

rm -rf "$dir" "$netlist"
mkdir -p "$results" "$out/netlists"
stop() {
  echo "synth $unit: FAILED, $1" | tee -a "$status"
  exit 1
}

# Find the unit in the elaborated top, the first instance standing for a
# unit that the top repeats
module=$(grep -o "^module \\\\$unit\\\$[^ ]*" "$top_rtlil" | sed 's/^module \\//' | sort | head -n 1)
if [ -z "$module" ]; then
  stop "no module $unit in $top_rtlil"
fi

# Keep the unit and the modules below it, named as the unit
cat > "$dir/extract.ys" << EOF
read_rtlil $top_rtlil
hierarchy -top \\$module
rename \\$module $unit
write_rtlil $dir/extracted.rtlil
EOF
if ! yosys -q -l "$dir/extract.log" -s "$dir/extract.ys" > /dev/null 2>&1; then
  stop "yosys could not extract the unit, see $dir/extract.log"
fi

# Name the modules below the unit from the unit rather than from its place
# in the top, and number the private names again from one in the order of
# the unit's own objects. Elaboration numbers them across the whole top, so
# a change in another unit would otherwise rename this one's wires and cells
# and change its mapping. The top's name counter is dropped for the same
# reason.
sed -i '/^autoidx /d' "$dir/extracted.rtlil"
{
  echo "read_rtlil $dir/extracted.rtlil"
  awk -v prefix="\$${module#*\$}." -v unit="$unit" '$1 == "module" && index($2, prefix) {
    at = index($2, prefix)
    name = substr($2, 2, at - 2) "$" unit "." substr($2, at + length(prefix))
    print "rename " $2 " " name
    print "chtype -map " $2 " " name
  }' "$dir/extracted.rtlil"
  echo "hierarchy -check -top $unit"
  echo "rename -enumerate -pattern kpc_private_%"
  echo "rename -hide w:kpc_private_* c:kpc_private_*"
  echo "write_rtlil $results/1_1_yosys_canonicalize.rtlil"
} > "$dir/renumber.ys"
if ! yosys -q -l "$dir/renumber.log" -s "$dir/renumber.ys" > /dev/null 2>&1; then
  stop "yosys could not renumber the unit, see $dir/renumber.log"
fi

# Map the unit with the flow's synthesis step
echo "synth $unit: synthesizing, log in $dir/synth.log"
start=$(date +%s)
if ! (cd "$flow_dir" && "${flow_make[@]}" do-yosys) > "$dir/synth.log" 2>&1; then
  tail -n 20 "$dir/synth.log"
  stop "the flow's synthesis step stopped"
fi
elapsed=$(($(date +%s) - start))
cp "$results/1_2_yosys.v" "$netlist"
cells=$(awk '/cells$/ {n = $1} END {print n}' "$flow_dir/reports/asap7/kpc/base/synth_stat.txt")
sha=$(sha256sum "$netlist" | cut -d ' ' -f 1)
echo "$cells $elapsed $sha" > "$dir/result.txt"
echo "synth $unit: PASSED, $cells cells in $elapsed s, netlist sha256 $sha" | tee "$status"
