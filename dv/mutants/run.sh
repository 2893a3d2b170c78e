#!/usr/bin/env bash
# Mutant run
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${1:-$root/build/mutants}")
table=${MUTANT_TABLE:-$root/dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-$root/dv/mutants/waivers.txt}
cpus=$(nproc)
jobs=${MUTANT_JOBS:-$cpus}
limit=${MUTANT_TIMEOUT:-900}
only=${MUTANTS:-}
mkdir -p "$out"
export CCACHE_DIR=${CCACHE_DIR:-$out/ccache}
if command -v ccache > /dev/null 2>&1; then
  export OBJCACHE=ccache
fi
# shellcheck source=dv/scripts/runner_lib.sh
source "$root/dv/scripts/runner_lib.sh"

# Share the cores between the rows that build at once, two compilers a row at least
build_jobs=${MUTANT_BUILD_JOBS:-$(((cpus + jobs - 1) / jobs))}
[ "$build_jobs" -ge 2 ] || build_jobs=2
# Roll the loops of every unit testbench: a mutant build writes no coverage,
# and its catching test is checked to pass on the unchanged tree the same way
export UNIT_BUILD_JOBS=$build_jobs COVERAGE=0 UNIT_ROLLED=${UNIT_ROLLED:-all}
export root out limit build_jobs

# Copy the tree a test needs, outside the repository's own build folder
copy_tree() {
  local dest=$1
  rm -rf "$dest"
  mkdir -p "$dest"
  (cd "$root" && tar -cf - Makefile rtl dv sw) | tar -xf - -C "$dest"
}
export -f copy_tree

# Build and run one catching test in a tree; the exit code is the verdict
# A failing test or the cycle watchdog kills a mutant. A build error or a
# wall-clock time-out does not. Every build leaves coverage out.
run_test() {
  local tree=$1 spec=$2 log=$3
  local kind name seed args rc trace arg
  read -r kind name seed args <<< "${spec//:/ }"
  case $kind in
    unit)
      # Stop at the first testbench of the unit that fails
      mkdir -p "$tree/build/unit"
      rm -f "$tree/build/unit/$name.failed"
      (cd "$tree" && UNIT_FAILED="$tree/build/unit/$name.failed" SEEDS="${seed:-1}" timeout "$limit" \
        bash "dv/unit/$name/run.sh" "$tree/build/unit/$name") > "$log" 2>&1
      rc=$?
      [ $rc -eq 124 ] && return 124
      # A unit testbench may build at several sizes, each with its own log
      if grep -qs "^%Error" $(find "$tree/build/unit/$name" -name build.log 2> /dev/null) /dev/null; then
        return 125
      fi
      test_passed $rc "$log" && return 0
      return 1
      ;;
    top | model)
      (cd "$tree" && make --no-print-directory tb-plain BUILD="$tree/build" JOBS="$build_jobs" PLAIN_TESTS="$plain_tests") > "$log.build" 2>&1 || return 125
      args=${args//@OUT@/$tree/build}
      # shellcheck disable=SC2086
      (cd "$tree" && timeout "$limit" "$tree/build/tb_plain/Vkpc_tb" +TEST="$name" +SEED="$seed" $args) > "$log" 2>&1
      rc=$?
      [ $rc -eq 124 ] && return 124
      test_passed $rc "$log" || return 1
      [ "$kind" = top ] && return 0

      # Check the test's trace against its model
      trace=
      for arg in $args; do
        case $arg in
          +TRACE=*) trace=${arg#+TRACE=} ;;
        esac
      done
      [ -n "$trace" ] || {
        echo "mutants: $name writes no +TRACE file" >> "$log"
        return 126
      }
      bash "$tree/dv/scripts/model_check.sh" "$name" "$trace" >> "$log" 2>&1 || return 1
      return 0
      ;;
    d2d)
      # Two dies on the two-die testbench, built in the tree
      (cd "$tree" && make --no-print-directory tb2 BUILD="$tree/build" JOBS="$build_jobs") > "$log.build" 2>&1 || return 125
      args=${args//@OUT@/$tree/build}
      # shellcheck disable=SC2086
      (cd "$tree" && timeout "$limit" "$tree/build/tb2/Vkpc_tb2" +TEST="$name" +SEED="$seed" $args) > "$log" 2>&1
      rc=$?
      [ $rc -eq 124 ] && return 124
      test_passed $rc "$log" && return 0
      return 1
      ;;
    *)
      echo "mutants: unknown test kind in '$spec'" > "$log"
      return 126
      ;;
  esac
}
export -f run_test

# Split the catching-test column, tests separated by semicolons, one per line
specs_of() {
  tr ';' '\n' <<< "$1" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//' | grep -v '^$'
}
export -f specs_of

# Apply one row to a fresh copy and run its tests
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 spec=$6
  local tree=$out/$id verdict at text start
  start=$(date +%s)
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

  # Run the catching tests in table order and stop at the first kill
  local test=0 one
  verdict=SURVIVED
  while read -r one; do
    test=$((test + 1))
    run_test "$tree" "$one" "$out/$id.$test.log" < /dev/null
    case $? in
      0) continue ;;
      1) verdict=KILLED ;;
      124)
        verdict=TIMEOUT
        continue
        ;;
      125) verdict=BUILD_ERROR ;;
      *) verdict=ERROR ;;
    esac
    break
  done < <(specs_of "$spec")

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
  cpu_seconds "$out/$id.times"
  echo "mutant $id ($file:$at, $spec): $verdict ($(($(date +%s) - start)) s, $REPLY s CPU)"
  # Keep the tree of a mutant that was not killed, for a look
  [ "$verdict" = KILLED ] && rm -rf "$tree"
}
export -f run_row

rows=$(grep -vE '^[[:space:]]*(#|$)' "$table")
[ -n "$rows" ] || { echo "mutants: FAILED, no rows in $table"; exit 1; }

# Build the top-level testbench with the tests of every row, whichever rows run
plain_tests=$(echo "$rows" | cut -f9 | while read -r spec; do specs_of "$spec"; done |
  awk -F: '$1 == "top" || $1 == "model" {print $2}' | sort -u | tr '\n' ' ')
export plain_tests
if [ -n "$only" ]; then
  rows=$(echo "$rows" | awk -F'\t' -v ids=" $only " 'index(ids, " " $1 " ")')
fi
rm -f "$out"/*.result

# Run one catching test on the unchanged tree
run_base() {
  local spec=$1 tag start
  start=$(date +%s)
  tag=$(echo "$spec" | cut -d' ' -f1 | tr -c 'A-Za-z0-9\n' '_')
  if run_test "$out/base" "$spec" "$out/base_$tag.log" < /dev/null; then
    cpu_seconds "$out/base_$tag.times"
    echo "mutants: base $spec passes ($(($(date +%s) - start)) s, $REPLY s CPU)"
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
specs=$(echo "$rows" | cut -f9 | while read -r spec; do specs_of "$spec"; done | sort -u)
if grep -qE '^(top|model):' <<< "$specs"; then
  start=$(date +%s)
  (cd "$out/base" && make --no-print-directory tb-plain BUILD="$out/base/build" JOBS="$cpus" PLAIN_TESTS="$plain_tests") > "$out/base_build.log" 2>&1 ||
    { echo "mutants: FAILED, the testbench does not build without a fault, log $out/base_build.log"; exit 1; }
  cpu_seconds "$out/base_build.times"
  echo "mutants: testbench built without a fault ($(($(date +%s) - start)) s, $REPLY s CPU)"
fi
if grep -q '^d2d:' <<< "$specs"; then
  start=$(date +%s)
  (cd "$out/base" && make --no-print-directory tb2 BUILD="$out/base/build" JOBS="$cpus") > "$out/base_build2.log" 2>&1 ||
    { echo "mutants: FAILED, the two-die testbench does not build without a fault, log $out/base_build2.log"; exit 1; }
  cpu_seconds "$out/base_build2.times"
  echo "mutants: two-die testbench built without a fault ($(($(date +%s) - start)) s, $REPLY s CPU)"
fi
tr '\n' '\0' <<< "$specs" | xargs -0 -n 1 -P "$jobs" bash -c 'run_base "$0"'
if [ -f "$out/base_failed" ]; then
  echo "mutants: FAILED, a catching test fails without a fault"
  exit 1
fi

# Run the rows, several at a time, the top-level rows first because their builds take longest
awk -F'\t' '$9 ~ /^(top|model|d2d):/' <<< "$rows" > "$out/order.tsv"
awk -F'\t' '$9 !~ /^(top|model|d2d):/' <<< "$rows" >> "$out/order.tsv"
while IFS=$'\t' read -r id _ file line _ _ old new spec; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$spec"
done < "$out/order.tsv" | xargs -0 -n 6 -P "$jobs" bash -c 'run_row "$0" "$1" "$2" "$3" "$4" "$5"'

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
