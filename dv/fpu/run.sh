#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
out=${FPU_BUILD_DIR:-$root/build/fpu}
vectors=$out/vectors
mkdir -p "$out" "$vectors"

rtl=(
  rtl/sq_pkg.sv
  rtl/sq_fp_round.sv
  rtl/sq_fp_add.sv
  rtl/sq_fp_mul.sv
  rtl/sq_fp_cmsub.sv
  rtl/sq_fp_recip_seed.sv
  rtl/sq_fp_rsqrt_seed.sv
  rtl/sq_fp_recip.sv
  rtl/sq_fp_rsqrt.sv
  rtl/sq_fpu.sv
)
tb=(
  dv/fpu/sq_fp_stream_check.sv
  dv/fpu/sq_fpu_client_check.sv
  dv/fpu/sq_fp_sweep_check.sv
  dv/fpu/sq_fpu_tb.sv
)

passed=0
failed=0

stop() {
  echo "FAIL $1"
  echo "$passed passed, $((failed + 1)) failed"
  exit 1
}

# the committed seed tables must match their generator
python3 "$root/scripts/gen_seed_tables.py" --rtl "$out" || stop "seed table generator"
for table in sq_fp_recip_seed sq_fp_rsqrt_seed; do
  if cmp -s "$out/$table.sv" "$root/rtl/$table.sv"; then
    echo "PASS $table: matches scripts/gen_seed_tables.py"
    passed=$((passed + 1))
  else
    echo "FAIL $table: differs from scripts/gen_seed_tables.py output"
    failed=$((failed + 1))
  fi
done

# no divide or modulo on a signal in the unit or its operators
if (cd "$root" && TMPDIR=/tmp yosys -q -l "$out/divide.log" -p "read_slang -D SYNTHESIS ${rtl[*]} \
  --top sq_fpu; hierarchy -top sq_fpu; proc; \
  select -assert-none t:\$div t:\$mod t:\$divfloor t:\$modfloor") >/dev/null 2>&1; then
  echo "PASS sq_fpu: no divide or modulo cell"
  passed=$((passed + 1))
else
  echo "FAIL sq_fpu: divide or modulo cell or no yosys run, see $out/divide.log"
  failed=$((failed + 1))
fi

python3 "$root/dv/fpu/gen_vectors.py" "$vectors" || stop "vector generator"

source "$root/dv/build_options.sh"
cd "$root"
verilator --binary --timing --assert --x-assign unique --x-initial unique \
  -j "${JOBS:-$(nproc)}" "${build_options[@]}" \
  -Wno-fatal -Irtl -DVECTOR_DIR="\"$vectors\"" --top-module sq_fpu_tb \
  -Mdir "$out/obj" -o sq_fpu_tb "${rtl[@]}" "${tb[@]}" >"$out/build.log" 2>&1 || {
  tail -30 "$out/build.log"
  echo "build failed: see $out/build.log"
  echo "$passed passed, $((failed + 1)) failed"
  exit 1
}

# FPU_SWEEP=1 adds the exhaustive error sweep of recip and rsqrt (about 7 minutes)
sweep_arg=()
if [ "${FPU_SWEEP:-0}" = 1 ]; then
  sweep_arg=(+sweep)
fi

sim_status=0
"$out/obj/sq_fpu_tb" +verilator+rand+reset+2 +verilator+seed+7 "${sweep_arg[@]}" |
  tee "$out/sim.log" || sim_status=$?
sim_passed=$(grep -c '^PASS ' "$out/sim.log" || true)
sim_failed=$(grep -c '^FAIL ' "$out/sim.log" || true)
if [ "$sim_status" -ne 0 ] || ! grep -q '^[0-9]* passed, [0-9]* failed$' "$out/sim.log"; then
  echo "FAIL simulation: exit status $sim_status or no closing line"
  sim_failed=$((sim_failed + 1))
fi
passed=$((passed + sim_passed))
failed=$((failed + sim_failed))

measure_status=0
measure_args=("$vectors")
if [ "${FPU_SWEEP:-0}" = 1 ]; then
  measure_args+=(--sweep-log "$out/sim.log")
fi
python3 "$root/dv/fpu/measure_error.py" "${measure_args[@]}" | tee "$out/measure.log" ||
  measure_status=$?
passed=$((passed + $(grep -c '^PASS ' "$out/measure.log" || true)))
failed=$((failed + $(grep -c '^FAIL ' "$out/measure.log" || true)))
if [ "$measure_status" -ne 0 ] && ! grep -q '^FAIL ' "$out/measure.log"; then
  echo "FAIL error measurement: exit status $measure_status"
  failed=$((failed + 1))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
