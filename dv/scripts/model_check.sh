#!/usr/bin/env bash
# Model check of a test trace
# usage: model_check.sh <test> <trace>
#        model_check.sh --list <test list> <trace folder>
# The second form checks every run of the list that has a model, with its
# +TRACE file and @OUT@ taken as the trace folder.
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
python=${PYTHON:-python3}

# Name the model script of a test, if it has one
model_of() {
  case $1 in
    pwr_est_trace) echo est_numpy.py ;;
    pwr_pi_scipy) echo pi_scipy.py ;;
    *) return 1 ;;
  esac
}

# Check one trace, failing on a test without a model or a missing trace
check() {
  local test=$1 trace=$2 model
  if ! model=$(model_of "$test"); then
    echo "model check: FAILED, no model for $test"
    return 1
  fi
  if [ ! -f "$trace" ]; then
    echo "model check: FAILED, no trace $trace for $test"
    return 1
  fi
  echo "model check: $test against $model"
  "$python" "$here/$model" "$trace"
}

if [ "${1:-}" != --list ]; then
  [ $# -eq 2 ] || {
    echo "usage: model_check.sh <test> <trace>"
    exit 2
  }
  check "$1" "$2"
  exit
fi

list=$2
folder=$3
status=0
checked=0
failed=0

# Check every listed run whose test has a model
while read -r name seed args; do
  model_of "$name" > /dev/null || continue
  trace=
  for arg in $args; do
    case $arg in
      +TRACE=*) trace=${arg#+TRACE=} ;;
    esac
  done
  if [ -z "$trace" ]; then
    echo "model check: FAILED, $name seed $seed writes no +TRACE file"
    status=1
    continue
  fi
  check "$name" "${trace//@OUT@/$folder}" || failed=$((failed + 1))
  checked=$((checked + 1))
done < <(grep -vE '^[[:space:]]*(#|$)' "$list")

echo "model check: $checked traces checked, $failed failed"
[ $failed -eq 0 ] || status=1
if [ $checked -eq 0 ]; then
  echo "model check: FAILED, no run of $list has a model"
  exit 1
fi
exit $status
