#!/usr/bin/env bash
# builds the sq_dma unit testbench into $BUILD/dma (build/mem/dma by default) and runs it on several seeds
# warnings do not stop the build here because lint runs as its own check
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${BUILD:-$root/build/mem}/dma
seeds=${SEEDS:-"1 2 3 4 5"}
mkdir -p "$out"
out=$(cd "$out" && pwd)
source "$root/dv/build_options.sh"

# sources relative to the tree, so that a mutant copy generates the same C++
cd "$root"
verilator --binary --timing --assert -j "${JOBS:-$(nproc)}" "${build_options[@]}" -Wall -Wno-fatal \
  --x-assign unique --x-initial unique \
  -Irtl --top-module sq_dma_tb -Mdir "$out/obj" -o sq_dma_tb \
  rtl/sq_lint.vlt dv/dma/sq_dma_tb.vlt rtl/sq_pkg.sv rtl/sq_ram_sp.sv rtl/sq_ram_1r1w.sv \
  rtl/sq_fifo.sv rtl/sq_dma_*.sv rtl/sq_dma.sv rtl/sq_hbuf_*.sv rtl/sq_hbuf.sv \
  dv/dma/sq_dma_tb_pkg.sv dv/dma/sq_dma_tb_axi.sv dv/dma/sq_dma_tb.sv \
  >"$out/build.log" 2>&1 || {
  tail -40 "$out/build.log"
  echo "build failed: see $out/build.log"
  echo "0 passed, 1 failed"
  exit 1
}

pass=0
fail=0
for seed in $seeds; do
  log=$out/seed$seed.log
  if "$out/obj/sq_dma_tb" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" >"$log" 2>&1; then
    status=ok
  else
    status=bad
  fi
  p=$(grep -c '^PASS' "$log" || true)
  f=$(grep -c '^FAIL' "$log" || true)
  closing=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" || true)
  if [[ $status == bad && $f -eq 0 ]] || [[ -z $closing ]]; then
    # a crash or a missing closing line counts as one more failure
    f=$((f + 1))
  fi
  echo "seed $seed: $p passed, $f failed"
  grep -E '^(FAIL|ERROR|%Error|%Warning)|Assertion' "$log" | head -10 || true
  pass=$((pass + p))
  fail=$((fail + f))
done
echo "$pass passed, $fail failed"
[[ $fail -eq 0 ]]
