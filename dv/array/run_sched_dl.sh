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

# scheduler alone against behavioural neighbours at both sizes, then the inversion read-out
# routing of both directions
source "$root/dv/build_options.sh"
cd "$root"
passed=0
failed=0
for run in tb_sched_dl:16 tb_sched_dl:4 tb_gj_rdout_dl:4; do
  top=${run%:*}
  d=${run#*:}
  obj="$build/${top}_d$d"
  log="$build/${top}_d$d.log"
  if [ "$top" = tb_sched_dl ]; then
    sources=(rtl/sq_pkg.sv rtl/sq_sched.sv)
    params=(-GD="$d")
  else
    sources=(rtl/sq_pkg.sv rtl/sq_gj_pkg.sv rtl/sq_gj_rdout.sv)
    params=(-GLANES="$d")
  fi
  if ! verilator --binary --timing --assert -j "${JOBS:-2}" "${build_options[@]}" \
      -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -Irtl -Idv/array --top-module "$top" "${params[@]}" -Mdir "$obj" \
      -o "$top" "${sources[@]}" "dv/array/$top.sv" \
      > "$build/verilate_${top}_d$d.log" 2>&1; then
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
  grep -E "^(job|read-out|  owner|FAIL|%Error|\[)|passed, " "$log" | sed "s/^/$top $d: /"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
