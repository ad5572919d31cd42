#!/usr/bin/env bash
# builds the sq_dma unit testbench into $BUILD/dma (build/mem/dma by default) and runs it on several seeds
# warnings do not stop the build here because lint runs as its own check
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=${BUILD:-$root/build/mem}/dma
seeds=${SEEDS:-"1 2 3 4 5"}
mkdir -p "$out"

verilator --binary --timing --assert -j "${JOBS:-$(nproc)}" -Wall -Wno-fatal \
  --x-assign unique --x-initial unique \
  -I"$root/rtl" --top-module sq_dma_tb -Mdir "$out/obj" -o sq_dma_tb \
  "$root/rtl/sq_lint.vlt" "$root/dv/dma/sq_dma_tb.vlt" "$root/rtl/sq_pkg.sv" "$root/rtl/sq_ram_sp.sv" "$root/rtl/sq_ram_1r1w.sv" \
  "$root"/rtl/sq_dma_*.sv "$root/rtl/sq_dma.sv" "$root"/rtl/sq_hbuf_*.sv "$root/rtl/sq_hbuf.sv" \
  "$root/dv/dma/sq_dma_tb_pkg.sv" "$root/dv/dma/sq_dma_tb_axi.sv" "$root/dv/dma/sq_dma_tb.sv" \
  >"$out/build.log" 2>&1 || { tail -40 "$out/build.log"; echo "0 passed, 1 failed"; exit 1; }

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
