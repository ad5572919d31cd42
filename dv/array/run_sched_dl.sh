#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build="$root/build/array"
while [ $# -gt 0 ]; do
  case "$1" in
    --build) build="$2"; shift 2 ;;
    *) echo "unknown option $1"; exit 2 ;;
  esac
done
mkdir -p "$build"
build=$(cd "$build" && pwd)

# scheduler alone against behavioural neighbours, downlink and the uplink-to-downlink switch
cd "$root"
passed=0
failed=0
for d in 16 4; do
  top=tb_sched_dl
  obj="$build/${top}_d$d"
  log="$build/${top}_d$d.log"
  if ! verilator --binary --timing --assert -j "${JOBS:-2}" -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -Irtl --top-module "$top" -GD=$d -Mdir "$obj" \
      -o "$top" rtl/sq_pkg.sv rtl/sq_sched.sv "dv/array/$top.sv" \
      > "$build/verilate_${top}_d$d.log" 2>&1; then
    tail -20 "$build/verilate_${top}_d$d.log"
    echo "$top D=$d: build failed"
    failed=$((failed + 1))
    continue
  fi
  if "$obj/$top" +verilator+rand+reset+2 +verilator+seed+7 > "$log" 2>&1 &&
      grep -q " passed, 0 failed" "$log"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
  grep -E "^(job|  owner|FAIL|%Error|\[)|passed, " "$log" | sed "s/^/$top D=$d: /"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
