#!/usr/bin/env bash
set -euo pipefail
root="$(cd "$(dirname "$0")/../.." && pwd)"
# a relative BUILD is taken from the calling folder, as the model library is made elsewhere
mkdir -p "${BUILD:-$root/build}"
build="$(cd "${BUILD:-$root/build}" && pwd)/dv_cvt"
mkdir -p "$build"
source "$root/dv/build_options.sh"
build_failed() {
  echo "build failed: $1"
  exit 1
}

make -s -C "$root/dv/model" lib BUILD="$build/model" || build_failed "reference model"
gcc -std=c99 -O2 -Wall -Wextra -Werror -ffp-contract=off -I"$root/dv/model" \
  -c "$root/dv/cvt/tb_dl_group.c" -o "$build/tb_dl_group.o" || build_failed "tb_dl_group.c"

# sources relative to the tree, so that a mutant copy generates the same C++
cd "$root"
rtl="${RTL_DIR:-rtl}"

# the C objects are linked through LDFLAGS, which the generated makefile does not track
rm -f "$build/obj/tb_cvt"
verilator --binary --timing --assert -O2 --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-UNUSEDSIGNAL \
  --top-module tb_cvt --Mdir "$build/obj" -o tb_cvt -j "${JOBS:-2}" "${build_options[@]}" \
  -LDFLAGS "$build/tb_dl_group.o $build/model/libsq_model.a -lm" \
  "$rtl/sq_pkg.sv" "$rtl/sq_ram_1r1w.sv" "$rtl/sq_fp_round.sv" "$rtl/sq_fp_add.sv" "$rtl/sq_fp_mul.sv" \
  "$rtl/sq_fp_recip_seed.sv" "$rtl/sq_fp_recip.sv" "$rtl/sq_fp_rsqrt_seed.sv" "$rtl/sq_fp_rsqrt.sv" \
  "$rtl/sq_fpu.sv" "$rtl/sq_fifo.sv" "$rtl/sq_cvt_fix2f.sv" "$rtl/sq_cvt_f2fix.sv" \
  "$rtl/sq_cvt_load.sv" "$rtl/sq_cvt_coef.sv" "$rtl/sq_cvt.sv" \
  dv/cvt/tb_cvt.sv >"$build/build.log" 2>&1 || {
  tail -40 "$build/build.log"
  build_failed "see $build/build.log"
}

"$build/obj/tb_cvt" +verilator+rand+reset+2 "$@"
