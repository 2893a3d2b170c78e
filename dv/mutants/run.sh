#!/usr/bin/env bash
# Mutant run
#
# Applies each row of the mutant table to its own copy of the tree, builds the
# row's catching test and runs it. A failing test or the cycle watchdog is a
# kill. A build error, a changed line or a wall-clock time-out is not.
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${1:-$root/build/mutants}")
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-$root/dv/mutants/waivers.txt}
jobs=${MUTANT_JOBS:-2}
limit=${MUTANT_TIMEOUT:-900}
only=${MUTANTS:-}
mkdir -p "$out"
export CCACHE_DIR=${CCACHE_DIR:-$out/ccache}
if command -v ccache > /dev/null 2>&1; then
  export OBJCACHE=ccache
fi
export root out limit

# Copy the tree a test needs, outside the repository's own build folder
copy_tree() {
  local dest=$1
  rm -rf "$dest"
  mkdir -p "$dest"
  (cd "$root" && tar -cf - Makefile rtl dv sw) | tar -xf - -C "$dest"
}
export -f copy_tree

# Build and run one catching test in a tree; the exit code is the verdict
run_test() {
  local tree=$1 spec=$2 log=$3
  local kind name seed args
  read -r kind name seed args <<< "${spec//:/ }"
  case $kind in
    unit)
      (cd "$tree" && SEEDS="${seed:-1}" timeout "$limit" bash "dv/unit/$name/run.sh" "$tree/build/unit/$name") > "$log" 2>&1
      local rc=$?
      [ $rc -eq 124 ] && return 124
      grep -q "build: " "$log" && grep -q "^%Error" "$tree/build/unit/$name/build.log" 2>/dev/null && return 125
      [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && return 0
      return 1
      ;;
    top | model)
      (cd "$tree" && make --no-print-directory tb BUILD="$tree/build" JOBS=2) > "$log.build" 2>&1 || return 125
      args=${args//@OUT@/$tree/build}
      # shellcheck disable=SC2086
      (cd "$tree" && timeout "$limit" "$tree/build/tb/Vkpc_tb" +TEST="$name" +SEED="$seed" $args) > "$log" 2>&1
      local rc=$?
      [ $rc -eq 124 ] && return 124
      [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "TEST FAILED" "$log" || return 1
      [ "$kind" = top ] && return 0

      # Check the test's trace against its model
      local checker
      case $name in
        pwr_est_trace) checker=est_numpy.py ;;
        pwr_pi_scipy) checker=pi_scipy.py ;;
        *) echo "mutants: no model check for $name" >> "$log"; return 126 ;;
      esac
      python3 "$tree/dv/scripts/$checker" "$tree/build/${name}_${seed}.txt" >> "$log" 2>&1 || return 1
      return 0
      ;;
    *)
      echo "mutants: unknown test kind in '$spec'" > "$log"
      return 126
      ;;
  esac
}
export -f run_test

# Apply one row to a fresh copy and run its test
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 spec=$6
  local tree=$out/$id verdict at text
  copy_tree "$tree"
  text=$(sed -n "${line}p" "$tree/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  at=$line
  if [ "$text" != "$old" ]; then
    # Follow a line that moved, if it still occurs exactly once
    mapfile -t hits < <(awk -v want="$old" '{t=$0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t); if (t == want) print NR}' "$tree/$file")
    if [ ${#hits[@]} -ne 1 ]; then
      echo "GONE" > "$out/$id.result"
      echo "mutant $id: GONE, '$old' is not one line of $file"
      return
    fi
    at=${hits[0]}
  fi
  NEW="$new" awk -v at="$at" 'NR == at {match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]} {print}' \
    "$tree/$file" > "$tree/$file.mut" && mv "$tree/$file.mut" "$tree/$file"
  run_test "$tree" "$spec" "$out/$id.log"
  case $? in
    0) verdict=SURVIVED ;;
    1) verdict=KILLED ;;
    124) verdict=TIMEOUT ;;
    125) verdict=BUILD_ERROR ;;
    *) verdict=ERROR ;;
  esac

  # Prove a survivor equivalent where the table has an equivalence script for it
  if [ "$verdict" = SURVIVED ] && [ -f "$root/dv/mutants/equiv/$id.eqy" ]; then
    sed "s|@GOLD@|$out/base|g; s|@GATE@|$tree|g" "$root/dv/mutants/equiv/$id.eqy" > "$tree/$id.eqy"
    if (cd "$tree" && timeout "$limit" eqy -j 2 -f "$id.eqy") > "$out/$id.eqy.log" 2>&1 &&
      grep -q "Successfully proved designs equivalent" "$out/$id.eqy.log"; then
      verdict=EQUIVALENT
    fi
  fi

  # Or by a SymbiYosys script, every task of which must pass
  if [ "$verdict" = SURVIVED ] && [ -f "$root/dv/mutants/equiv/$id.sby" ]; then
    sed "s|@GOLD@|$out/base|g; s|@GATE@|$tree|g" "$root/dv/mutants/equiv/$id.sby" > "$tree/$id.sby"
    if (cd "$tree" && TMPDIR=/tmp timeout "$limit" sby -f "$id.sby") > "$out/$id.sby.log" 2>&1 &&
      grep -q "DONE (PASS" "$out/$id.sby.log" && ! grep -q "DONE ([^P]" "$out/$id.sby.log"; then
      verdict=EQUIVALENT
    fi
  fi
  echo "$verdict" > "$out/$id.result"
  echo "mutant $id ($file:$at, $spec): $verdict"
  # Keep the tree of a mutant that was not killed, for a look
  [ "$verdict" = KILLED ] && rm -rf "$tree"
}
export -f run_row

rows=$(grep -vE '^[[:space:]]*(#|$)' "$table")
[ -n "$rows" ] || { echo "mutants: FAILED, no rows in $table"; exit 1; }
if [ -n "$only" ]; then
  rows=$(echo "$rows" | awk -F'\t' -v ids=" $only " 'index(ids, " " $1 " ")')
fi
rm -f "$out"/*.result

# Run one catching test on the unchanged tree
run_base() {
  local spec=$1 tag
  tag=$(echo "$spec" | cut -d' ' -f1 | tr -c 'A-Za-z0-9\n' '_')
  if run_test "$out/base" "$spec" "$out/base_$tag.log"; then
    echo "mutants: base $spec passes"
  else
    echo "mutants: base $spec FAILED without a fault, log $out/base_$tag.log"
    touch "$out/base_failed"
  fi
}
export -f run_base

# Run every catching test without a fault first, several at a time
echo "mutants: checking that each catching test passes without a fault"
rm -f "$out/base_failed"
copy_tree "$out/base"
if echo "$rows" | cut -f9 | grep -qE '^(top|model):'; then
  (cd "$out/base" && make --no-print-directory tb BUILD="$out/base/build" JOBS="$jobs") > "$out/base_build.log" 2>&1 ||
    { echo "mutants: FAILED, the testbench does not build without a fault, log $out/base_build.log"; exit 1; }
fi
echo "$rows" | cut -f9 | sort -u | tr '\n' '\0' | xargs -0 -n 1 -P "$jobs" bash -c 'run_base "$0"'
if [ -f "$out/base_failed" ]; then
  echo "mutants: FAILED, a catching test fails without a fault"
  exit 1
fi

# Run the rows, several at a time
echo "$rows" | while IFS=$'\t' read -r id _ file line _ _ old new spec; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$spec"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_row "$0" "$1" "$2" "$3" "$4" "$5"'

# Score the run
killed=0
equivalent=0
survived=0
waived=0
broken=0
echo "mutants: results"
while IFS=$'\t' read -r id unit file line kind op _ _ spec; do
  verdict=ERROR
  [ -f "$out/$id.result" ] && read -r verdict < "$out/$id.result"
  note=""
  if [ "$verdict" = SURVIVED ] || [ "$verdict" = TIMEOUT ]; then
    if grep -qE "^$id[[:space:]]+[^[:space:]]" "$waivers" 2>/dev/null; then
      note="waived: $(grep -E "^$id[[:space:]]" "$waivers" | cut -f2-)"
      waived=$((waived + 1))
    else
      survived=$((survived + 1))
    fi
  elif [ "$verdict" = KILLED ]; then
    killed=$((killed + 1))
  elif [ "$verdict" = EQUIVALENT ]; then
    equivalent=$((equivalent + 1))
    note="proved equivalent by $(ls "$root/dv/mutants/equiv/$id".{eqy,sby} 2>/dev/null | sed "s|^$root/||" | head -n 1)"
  else
    broken=$((broken + 1))
  fi
  printf '  %-4s %-9s %-28s %5s %-8s %-11s %-12s %s %s\n' "$id" "$unit" "$file" "$line" "$kind" "$op" "$verdict" "$spec" "$note"
done <<< "$rows"

total=$(echo "$rows" | wc -l)
echo "mutants: $total rows, $killed killed, $equivalent proved equivalent, $survived survived, $waived waived, $broken not run to a verdict"
if [ "$waived" -gt 2 ]; then
  echo "mutants: FAILED, $waived waivers, at most 2 are allowed"
  exit 1
fi
if [ $survived -ne 0 ] || [ $broken -ne 0 ]; then
  echo "mutants: FAILED"
  exit 1
fi
echo "mutants: PASSED"
