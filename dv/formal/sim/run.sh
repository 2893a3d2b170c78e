#!/usr/bin/env bash
# Run the proof properties as concurrent assertions in Verilator on fixed seeds
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=${1:-$root/build/formal/sim}
seeds=${SEEDS:-"1 2 3"}
here=$root/dv/formal/sim
rtl=$root/rtl
mkdir -p "$out"
out=$(cd "$out" && pwd)

# Bench name and its design files
benches=(
  "tb_kpc_dvfs_seq_sva kpc_dvfs_fsm.sv kpc_dvfs_seq.sv"
  "tb_kpc_droop_resp_sva kpc_droop_resp.sv"
  "tb_kpc_droop_pred_sva kpc_droop_pred.sv"
  "tb_kpc_alloc_sva kpc_alloc_search.sv kpc_alloc_claim.sv kpc_alloc_core.sv kpc_alloc_dom.sv kpc_alloc.sv"
  "tb_kpc_d2d_split_sva kpc_d2d_split.sv"
  "tb_kpc_d2d_pri_sva kpc_d2d_split.sv kpc_d2d_pri.sv"
)

status=0
for entry in "${benches[@]}"; do
  read -r bench files <<<"$entry"
  sources=("$rtl/kpc_pkg.sv" "$root/dv/common/kpc_bench_pkg.sv")
  for file in $files; do
    sources+=("$rtl/$file")
  done
  echo "sim: build $bench"
  if ! python3 "$root/dv/formal/cpu_time.py" "$out/$bench.build.cpu" \
    verilator -f "$root/dv/scripts/verilator_sim.f" -j "${SIM_BUILD_JOBS:-4}" \
    +incdir+"$root/dv/formal" -Mdir "$out/$bench" -o V$bench --top-module "$bench" \
    "${sources[@]}" "$here/$bench.sv" >"$out/$bench.build.log" 2>&1; then
    tail -n 20 "$out/$bench.build.log"
    echo "sim: $bench does not build"
    status=1
    continue
  fi
  echo "sim: $bench built in $(cat "$out/$bench.build.cpu") s CPU"
  for seed in $seeds; do
    echo "sim: run $bench seed $seed"
    log=$out/$bench.seed$seed.log
    python3 "$root/dv/formal/cpu_time.py" "$out/$bench.seed$seed.cpu" \
      "$out/$bench/V$bench" +verilator+seed+"$seed" >"$log" 2>&1
    code=$?
    grep -v "^-" "$log" | tail -n 3 | sed 's/^/  /'
    echo "  $(cat "$out/$bench.seed$seed.cpu" 2>/dev/null || echo '?') s CPU"
    if [ $code -ne 0 ] || ! grep -q "TEST PASSED" "$log"; then
      status=1
    fi
  done
done

if [ $status -eq 0 ]; then
  echo "TEST PASSED"
else
  echo "TEST FAILED"
fi
exit $status
