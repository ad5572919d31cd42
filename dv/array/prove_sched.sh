#!/usr/bin/env bash
# usage: dv/array/prove_sched.sh
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}
mkdir -p "$build"
build=$(cd "$build" && pwd)/sched_formal
export TMPDIR=/tmp
cd "$root/dv/array"
if sby -f -d "$build" sq_sched.sby; then
  echo "1 passed, 0 failed"
else
  echo "0 passed, 1 failed"
  exit 1
fi
