#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/array"
tops="tb_array tb_core tb_cost tb_sched_rate tb_array_dl"
while [ $# -gt 0 ]; do
  case "$1" in
    --build) build="$2"; shift 2 ;;
    --only) tops="$2"; shift 2 ;;
    *) echo "unknown option $1"; exit 2 ;;
  esac
done
mkdir -p "$build"
build=$(cd "$build" && pwd)

rtl=(
  rtl/sq_pkg.sv rtl/sq_array_pkg.sv rtl/sq_array_delay.sv rtl/sq_array_cell.sv
  rtl/sq_array_quad.sv rtl/sq_array_stage.sv rtl/sq_array_stage_sample.sv
  rtl/sq_array_stage_filter.sv rtl/sq_array_stage_gram.sv rtl/sq_array_stage_build.sv
  rtl/sq_array_coef.sv rtl/sq_array_coef_bank.sv rtl/sq_array_seq.sv
  rtl/sq_array_drain.sv rtl/sq_array.sv rtl/sq_sched.sv rtl/sq_jobq_cost.sv
)

# array alone against the integer reference, then scheduler and array against behavioural
# neighbours, then the admission cost against the reference model, then the scheduler's command
# rate and the downlink passes, each at the product size and the layout size
make -s -C "$root/dv/model" lib BUILD="$build/model"
source "$root/dv/build_options.sh"
cd "$root"
passed=0
failed=0
for d in ${ARRAY_SIZES:-16 4}; do
  for top in $tops; do
    obj="$build/${top}_d$d"
    log="$build/${top}_d$d.log"
    if ! verilator --binary --timing --assert -j "${JOBS:-2}" "${build_options[@]}" \
        -Wno-fatal -Wno-lint -Wno-style \
        --x-assign unique --x-initial unique -Irtl -Idv/array --top-module "$top" -GD=$d -Mdir "$obj" \
        -o "$top" "${rtl[@]}" dv/tb/sq_tb_cost_mon.sv "dv/array/$top.sv" \
        "$build/model/libsq_model.a" > "$build/verilate_${top}_d$d.log" 2>&1; then
      tail -20 "$build/verilate_${top}_d$d.log"
      echo "build failed: $top D=$d"
      failed=$((failed + 1))
      continue
    fi
    if "$obj/$top" +verilator+rand+reset+2 +verilator+seed+7 > "$log" 2>&1 &&
        grep -q " passed, 0 failed" "$log"; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
    fi
    grep -E "^(job|shape|retry|rate|FAIL|cost monitor: [0-9]|cost D)|passed, " "$log" | sed "s/^/$top D=$d: /"
  done
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
