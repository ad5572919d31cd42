#!/usr/bin/env bash
# usage: dv/jobq/prove.sh
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build}
mkdir -p "$build"
build=$(cd "$build" && pwd)/jobq_formal
export TMPDIR=/tmp
cd "$root/dv/jobq"
if sby -f -d "$build" sq_jobq_cost.sby; then
  echo "1 passed, 0 failed"
else
  echo "0 passed, 1 failed"
  exit 1
fi
