#!/usr/bin/env bash
# Builds the RAM wrappers with their flop branch and with the macro models, drives both with the
# same traffic and compares the read data cycle by cycle
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}/gate_ram
jobs=${JOBS:-2}
mkdir -p "$build"
cd "$root"

sources=(dv/gate/macros/*.sv rtl/sq_ram_sp.sv rtl/sq_ram_1r1w.sv dv/gate/sq_gate_ram_tb.sv)
failed=0

for branch in flops macros; do
  defines=()
  [ "$branch" = macros ] && defines=(+define+SQ_ASAP7_MACROS)
  if ! verilator --binary -j "$jobs" --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
      --x-assign unique --x-initial unique --top-module sq_gate_ram_tb "${defines[@]}" \
      --Mdir "$build/$branch" -o sim "${sources[@]}" > "$build/$branch.build.log" 2>&1; then
    tail -20 "$build/$branch.build.log"
    echo "FAIL ram_$branch (build, log $build/$branch.build.log)"
    failed=1
    continue
  fi
  if ! "$build/$branch/sim" +trace="$build/$branch.trace" +verilator+seed+1 +verilator+rand+reset+2 \
      > "$build/$branch.log" 2>&1; then
    echo "FAIL ram_$branch (run, log $build/$branch.log)"
    failed=1
  fi
done

# every shape must take the macro branch, or the comparison would be of flops with flops
mapped=$(grep -c ' on macro kind ' "$build/macros.log" 2>/dev/null || true)
unmapped=$(grep -c ' in flops' "$build/macros.log" 2>/dev/null || true)
lines=$(wc -l < "$build/flops.trace" 2>/dev/null || echo 0)
if [ "$failed" -eq 0 ] && [ "$mapped" -eq 17 ] && [ "$unmapped" -eq 0 ] && [ "$lines" -gt 0 ] &&
   cmp -s <(sort "$build/flops.trace") <(sort "$build/macros.trace"); then
  echo "PASS ram_macros (17 shapes on macros, $lines reads compared)"
  echo "1 passed, 0 failed"
else
  [ -f "$build/macros.trace" ] && diff <(sort "$build/flops.trace") <(sort "$build/macros.trace") | head -5
  echo "FAIL ram_macros ($mapped shapes on macros, $unmapped in flops, $lines reads)"
  echo "0 passed, 1 failed"
  exit 1
fi
