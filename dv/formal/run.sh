#!/usr/bin/env bash
# usage: dv/formal/run.sh [build folder] [proof names]
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${1:-$root/build/formal}
shift || true
mkdir -p "$build"
build=$(cd "$build" && pwd)
export TMPDIR=/tmp

for tool in sby yosys yosys-smtbmc bitwuzla; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: $tool not found"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

# name, folder of the .sby file, .sby file, task of the .sby file if it has tasks
proofs=(
  "ownership dv/array sq_sched.sby"
  "admission dv/jobq sq_jobq_cost.sby"
  "tag_order dv/formal sq_gj.sby"
  "records dv/formal sq_post_record.sby"
  "termination dv/formal sq_post_record_term.sby"
  "status dv/formal sq_jobq_status.sby"
  "array_bound_d4 dv/formal sq_array_bound.sby d4"
  "array_bound_d16 dv/formal sq_array_bound.sby d16"
  "retry_d4 dv/formal sq_sched_retry.sby d4"
  "retry_d16 dv/formal sq_sched_retry.sby d16"
  "flush_array_d4 dv/formal sq_sched_flush.sby d4"
  "flush_array_d16 dv/formal sq_sched_flush.sby d16"
  "flush_gj dv/formal sq_gj_flush.sby"
  "flush_fetch dv/formal sq_sched_fetch_flush.sby"
  "flush_dma_rd dv/formal sq_dma_rd_flush.sby"
  "flush_cvt dv/formal sq_cvt_flush.sby"
  "flush_post dv/formal sq_post_flush.sby"
  "flush_dma_wr dv/formal sq_dma_wr_flush.sby"
  "flush_post_write dv/formal sq_post_write_flush.sby"
  "flush_dma_fetch dv/formal sq_dma_fetch_flush.sby"
)

passed=0
failed=0
for entry in "${proofs[@]}"; do
  read -r name dir file task <<< "$entry"
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  work=$build/$name
  log=$build/$name.log
  depth=$(sed -n 's/^depth *//p' "$root/$dir/$file")
  start=$(date +%s)
  # the write path proof takes up to about nine minutes beside other jobs
  limit=900
  if [ "$name" = flush_dma_wr ]; then
    limit=1800
  fi
  (cd "$root/$dir" && timeout "$limit" sby -f -d "$work" "$file" ${task:-}) > "$log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  # only a k-induction pass counts, anything else fails the run
  if [ "$status" -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$log" &&
    grep -q "successful proof by k-induction" "$log"; then
    echo "formal $name: proved by k-induction at depth $depth in $seconds s"
    passed=$((passed + 1))
  else
    verdict=$(grep -o "DONE ([A-Z]*" "$log" | tail -n 1 | sed 's/DONE (//')
    echo "formal $name: not proved, sby verdict ${verdict:-missing} (status $status) after $seconds s, see $log"
    grep "failed assertion" "$log" | sed 's/^.*summary: */  /'
    failed=$((failed + 1))
  fi
done

# a requested name that matches no proof is a failure
if [ $# -gt 0 ] && [ $((passed + failed)) -ne $# ]; then
  echo "formal: $(($# - passed - failed)) requested proof names not found"
  failed=$((failed + $# - passed - failed))
fi

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
