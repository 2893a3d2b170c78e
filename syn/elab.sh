#!/usr/bin/env bash
# Elaborate the design in Yosys and fail on latches, loops, undriven or multiply driven nets
set -uo pipefail
flist=$1
top=$2
out=$3
macros=${4:+-f $4}
mkdir -p "$out"
log="$out/elab.log"

echo "elab: reading $flist (top $top) with read_slang"
# Check loops and conflicting drivers, then latches, then undriven bits. Undriven bits
# get \$anyseq drivers, and after opt_clean any such driver that reaches a named net
# is an undriven net of the source. Unnamed ones are the frontend's own don't-care
# mux inputs and are not nets of the design.
yosys -q -l "$log" -p "
  read_slang -f $flist $macros --top $top
  hierarchy -check -top $top
  proc
  flatten
  tee -o $out/check.txt check -assert
  tee -o $out/latches.txt select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  setundef -undriven -anyseq
  opt_clean
  tee -o $out/undriven.txt select -assert-none t:\$anyseq %x:+[Y] w:* %i w:\$* %d
  tee -o $out/stat.txt stat
" > /dev/null 2>&1
rc=$?
if [ $rc -ne 0 ]; then
  echo "elab: FAILED (yosys exit $rc), see $log"
  grep -E "ERROR|Warning|Selection contains" -A4 "$log" | head -40
  exit 1
fi
grep -E "Number of cells|cells$" "$out/stat.txt" | tail -n 1
echo "elab: PASSED, no latch, combinational loop, undriven or multiply driven net in $top"
