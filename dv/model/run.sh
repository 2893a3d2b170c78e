#!/usr/bin/env bash
# Murphi model of the die-to-die budget exchange
set -euo pipefail

out=${1:-build/model}
here=$(cd "$(dirname "$0")" && pwd)
model=$here/kpc_d2d.m
budget=300
threads=${MODEL_THREADS:-3}

for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "model: FAIL, $tool is not on PATH (apt package rumur gives rumur)" >&2
    exit 1
  fi
done
if [[ ! -f $model ]]; then
  echo "model: FAIL, $model is missing" >&2
  exit 1
fi
mkdir -p "$out"

# Check one configuration: name, then sed expressions for the constants
check() {
  local name=$1
  shift
  local left=$((budget - SECONDS))
  if ((left <= 0)); then
    echo "model: FAIL, no time left for $name within ${budget} s" >&2
    return 1
  fi

  echo "model: $name, generating the verifier"
  sed "$@" "$model" >"$out/$name.m"
  rumur --quiet --threads "$threads" --output "$out/$name.c" "$out/$name.m"
  echo "model: $name, compiling"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

  echo "model: $name, checking with ${left} s left"
  local start=$SECONDS
  local status=0
  timeout "$left" "$out/$name" >"$out/$name.log" 2>&1 || status=$?
  local took=$((SECONDS - start))
  local states
  states=$(grep -a -E '^[[:space:]]*[0-9]+ states, ' "$out/$name.log" | tail -n 1 | awk '{print $1}')

  if ((status == 124)); then
    echo "model: $name FAIL, timed out after ${took} s" >&2
    return 1
  fi
  if ! grep -a -q 'No error found' "$out/$name.log" || [[ -z $states ]] || ((status != 0)); then
    grep -a -E 'failed|violated|deadlock|error' "$out/$name.log" | head -n 5 >&2 || true
    echo "model: $name FAIL (exit $status), see $out/$name.log" >&2
    return 1
  fi

  # A cover that is never reached means the run did not exercise that case
  if grep -a -E 'cover .* hit 0 times' "$out/$name.log" >&2; then
    echo "model: $name FAIL, a cover was never reached" >&2
    return 1
  fi
  grep -a -E 'cover .* hit' "$out/$name.log" | sed 's/^[[:space:]]*/model:   /'
  echo "model: $name PASS, $states states in ${took} s"
}

check safety \
  -e 's/^  VAL_MAX: .*/  VAL_MAX: 2;/' \
  -e 's/^  PEER_RES: .*/  PEER_RES: 2;/' \
  -e 's/^  UNCAPPED: .*/  UNCAPPED: 1;/' \
  -e 's/^  SETTLE: .*/  SETTLE: 0;/'

check settling \
  -e 's/^  VAL_MAX: .*/  VAL_MAX: 1;/' \
  -e 's/^  PEER_RES: .*/  PEER_RES: 1;/' \
  -e 's/^  UNCAPPED: .*/  UNCAPPED: 1;/' \
  -e 's/^  SETTLE: .*/  SETTLE: 1;/'

echo "model: PASS in ${SECONDS} s"
