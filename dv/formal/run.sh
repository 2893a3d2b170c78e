#!/usr/bin/env bash
# Run every proof and fail on any result but a pass
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/formal}
limit=${FORMAL_TIMEOUT:-900}
jobs=${FORMAL_JOBS:-3}
here=$root/dv/formal
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Proof file and task, longest first so that the parallel runs finish together
runs=(
  "kpc_alloc serial"
  "kpc_d2d_split unmet"
  "kpc_d2d_split met"
  "kpc_droop_resp bound"
  "kpc_alloc surplus"
  "kpc_dvfs_seq active"
  "kpc_dvfs_seq active2_1"
  "kpc_dvfs_seq active2_0"
  "kpc_alloc phases"
  "kpc_dvfs_seq kept2_1"
  "kpc_dvfs_seq kept2_0"
  "kpc_dvfs_seq kept"
  "kpc_dvfs_seq order2"
  "kpc_alloc prove"
  "kpc_dvfs_seq order"
  "kpc_alloc cover"
  "kpc_droop_pred rules"
  "kpc_alloc_core prove"
  "kpc_alloc_dom prove"
  "kpc_dvfs_seq cover"
  "kpc_droop_resp level"
  "kpc_alloc_dom cover"
  "kpc_alloc_search prove"
  "kpc_droop_resp action"
  "kpc_droop_pred prove"
  "kpc_droop_pred cover"
  "kpc_alloc_search cover"
  "kpc_droop_resp cover"
  "kpc_d2d_split cut"
  "kpc_d2d_pri prove"
  "kpc_d2d_split cover"
  "kpc_d2d_pri cover"
)

# Run one task and leave its result, wall time and CPU time in a file
run_one() {
  local proof=$1 task=$2
  local dir=$out/${proof}_${task}
  local start result took cpu
  start=$(date +%s)
  echo "formal: start $proof $task"
  python3 "$here/cpu_time.py" "$out/${proof}_${task}.cpu" \
    timeout "$limit" sby -f -d "$dir" "$here/$proof.sby" "$task" >"$out/${proof}_${task}.log" 2>&1
  local code=$?
  took=$(($(date +%s) - start))
  cpu=$(awk 'NF == 1 { printf "%d", $1 + 0.5 }' "$out/${proof}_${task}.cpu" 2>/dev/null)
  result=$(cut -d' ' -f1 "$dir/status" 2>/dev/null || echo ERROR)
  if [ $code -eq 124 ]; then
    result=TIMEOUT
  fi
  echo "$result $took ${cpu:-?}" >"$out/${proof}_${task}.result"
  echo "formal: $proof $task $result in ${took}s, ${cpu:-?}s CPU"
}

cd "$here" || exit 1
rm -f "$out"/*.result
running=0
for entry in "${runs[@]}"; do
  read -r proof task <<<"$entry"
  run_one "$proof" "$task" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

status=0
echo "formal: summary"
for entry in "${runs[@]}"; do
  read -r proof task <<<"$entry"
  read -r result took cpu <"$out/${proof}_${task}.result" 2>/dev/null || { result=ERROR; took=0; cpu=0; }
  printf '  %-18s %-8s %-8s %5ss %5ss CPU\n' "$proof" "$task" "$result" "$took" "$cpu"
  if [ "$result" != "PASS" ]; then
    status=1
    grep -h "failed assertion\|unreached cover" "$out/${proof}_${task}.log" | sed 's/^/    /' | head -n 3
  fi
done

if [ $status -eq 0 ]; then
  echo "TEST PASSED"
else
  echo "TEST FAILED"
fi
exit $status
