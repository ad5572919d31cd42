#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/gj"
sweep=0
while [ $# -gt 0 ]; do
  case "$1" in
    --build) build="$2"; shift 2 ;;
    --sweep) sweep=1; shift ;;
    *) echo "unknown option $1"; exit 2 ;;
  esac
done
mkdir -p "$build"
cases="$root/dv/tests/cases/gj"

rtl=(
  rtl/sq_pkg.sv rtl/sq_ram_1r1w.sv rtl/sq_fp_round.sv rtl/sq_fp_add.sv rtl/sq_fp_mul.sv rtl/sq_fp_cmsub.sv
  rtl/sq_fp_recip_seed.sv rtl/sq_fp_recip.sv rtl/sq_gj_pkg.sv rtl/sq_gj_rr.sv rtl/sq_gj_pipe.sv
  rtl/sq_gj_mag2.sv rtl/sq_gj_slot.sv rtl/sq_gj_store.sv rtl/sq_gj_pivot.sv rtl/sq_gj_rdout.sv
  rtl/sq_gj.sv
)

# reference model and simulator
make -s -C "$root/dv/model" lib BUILD="$build/model"
source "$root/dv/build_options.sh"
cd "$root"

verilate() {
  local dir="$1"
  shift
  verilator --binary --timing --assert -j "${JOBS:-$(nproc)}" "${build_options[@]}" \
    -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -Irtl --top-module tb_gj -Mdir "$dir" "$@" \
    -o tb_gj "${rtl[@]}" dv/gj/tb_gj.sv "$build/model/libsq_model.a" > "$dir.log" 2>&1 || {
    tail -40 "$dir.log"
    echo "build failed: see $dir.log"
    echo "0 passed, 1 failed"
    exit 1
  }
}

verilate "$build/obj"
sim="$build/obj/tb_gj"

passed=0
failed=0

tally() {
  local log="$1"
  local line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1 || true)
  if [ -z "$line" ]; then
    echo "  no result line in $log"
    failed=$((failed + 1))
    return
  fi
  passed=$((passed + $(echo "$line" | cut -d' ' -f1)))
  failed=$((failed + $(echo "$line" | cut -d' ' -f3)))
}

run() {
  local name="$1"
  local set="$2"
  shift 2
  local log="$build/$name.log"
  echo "== $name"
  if ! "$sim" +verilator+rand+reset+2 +verilator+seed+7 +test="$name" \
    +cases="$set" "$@" > "$log" 2>&1; then
    echo "  simulation exited with an error"
    failed=$((failed + 1))
  fi
  grep -E '^(FAIL|  |[a-z_0-9]+:)' "$log" | grep -v '^  [a-z]' | head -20 || true
  grep -E '%Error|Assertion failed|\$fatal' "$log" | head -5 || true
  tally "$log"
}

accuracy() {
  local set="$1"
  local dump="$2"
  echo "== accuracy table"
  if python3 "$root/dv/gj/accuracy.py" --cases "$set" --inverses "$dump" > "$build/accuracy_table.log" 2>&1; then
    :
  fi
  cat "$build/accuracy_table.log"
  tally "$build/accuracy_table.log"
}

if [ "$sweep" -eq 0 ]; then
  run accuracy "$cases/accuracy.txt" +out="$build/accuracy_inverses.txt"
  accuracy "$cases/accuracy.txt" "$build/accuracy_inverses.txt"
  run batch8 "$cases/batch8.txt" +repeat=4
  run batch16 "$cases/batch16.txt" +repeat=10
  run batch_every_n "$cases/accuracy.txt"
  run singular "$cases/singular.txt" +retry_delay=5
  run directed "$cases/directed.txt"
  run directed_reversed "$cases/directed.txt" +reverse_rows=1
  run singular_batch "$cases/singular_batch.txt" +retry_delay=20
  run stall "$cases/mixed.txt" +post_stall=40 +cvt_stall=40 +elem_gap=20 +retry_delay=10 +seed=3
  run allowance "$cases/allowance.txt" +retry_delay=5
  run allowance_stall "$cases/allowance.txt" +retry_max=3 +post_stall=40 +cvt_stall=40 \
    +elem_gap=20 +retry_delay=10 +seed=8
  run term "$cases/mixed.txt" +post_stall=10 +seed=4
  run term_at_free "$cases/mixed.txt" +seed=6
  run reset "$cases/mixed.txt" +cvt_stall=10 +seed=5
  run mismatched_header "$cases/directed.txt"
else
  python3 "$root/dv/gj/gen_cases.py" --out "$build/sweep_cases" --accuracy-per-n 64
  run accuracy "$build/sweep_cases/accuracy.txt" +out="$build/sweep_inverses.txt"
  accuracy "$build/sweep_cases/accuracy.txt" "$build/sweep_inverses.txt"
  for seed in 11 12 13 14 15 16 17 18; do
    run stall "$cases/mixed.txt" +post_stall=60 +cvt_stall=30 +elem_gap=40 +retry_delay=30 +seed=$seed
  done

  # two lanes, function only
  verilate "$build/obj_lanes2" -GLANES=2
  sim="$build/obj_lanes2/tb_gj"
  run directed "$cases/directed.txt"
  run singular_batch "$cases/singular_batch.txt" +retry_delay=20
  run stall "$cases/mixed.txt" +post_stall=40 +cvt_stall=40 +elem_gap=20 +retry_delay=10 +seed=21
  run term "$cases/mixed.txt" +seed=22
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
