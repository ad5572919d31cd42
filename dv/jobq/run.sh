#!/usr/bin/env bash
# usage: dv/jobq/run.sh [seed] [batches]
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}/jobq
seed=${1:-1}
batches=${2:-60}
mkdir -p "$build"
build=$(cd "$build" && pwd)
source "$root/dv/build_options.sh"
build_failed() {
  echo "build failed: $1"
  echo "0 passed, 1 failed"
  exit 1
}

cflags=(-std=c99 -O2 -Wall -Wextra -Werror -fPIC -ffp-contract=off)
objects=()
for src in "$root"/dv/model/sq_fp.c "$root"/dv/model/sq_model_gj.c "$root"/dv/model/sq_model.c "$root"/dv/model/sq_model_dl.c \
  "$root"/dv/jobq/sq_jobq_tb.c; do
  obj="$build/$(basename "${src%.c}").o"
  gcc "${cflags[@]}" -I"$root/dv/model" -I"$root/sw" -c "$src" -o "$obj" || build_failed "$src"
  objects+=("$obj")
done
rm -f "$build/libjobq_tb.a"
ar rcs "$build/libjobq_tb.a" "${objects[@]}"

# sources relative to the tree, so that a mutant copy generates the same C++
cd "$root"
rtl=${RTL:-rtl}

# the testbench mixes int arithmetic into narrower fields on purpose, so width warnings are off
verilator --binary --timing --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-CASEINCOMPLETE \
  --top-module sq_jobq_tb -I"$rtl" -Idv/jobq --Mdir "$build/obj" \
  -o Vsq_jobq_tb -j "${JOBS:-$(nproc)}" "${build_options[@]}" \
  "$rtl/sq_lint.vlt" "$rtl/sq_pkg.sv" "$rtl/sq_csr.sv" "$rtl/sq_jobq_axi.sv" \
  "$rtl/sq_jobq_check.sv" "$rtl/sq_jobq_cost.sv" "$rtl/sq_jobq.sv" dv/jobq/sq_jobq_tb.sv \
  "$build/libjobq_tb.a" -LDFLAGS -lm >"$build/build.log" 2>&1 || {
  tail -40 "$build/build.log" >&2
  build_failed "see $build/build.log"
}

# an assertion stops the simulation before its own summary line
rc=0
"$build/obj/Vsq_jobq_tb" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
  +batches="$batches" +verilator+quiet | tee "$build/sim.log" || rc=$?
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$build/sim.log" | tail -1 || true)
if [ -z "$summary" ]; then
  echo "0 passed, 1 failed"
  exit 1
fi
echo "$summary"
exit "$rc"
