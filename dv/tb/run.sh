#!/usr/bin/env bash
# usage: run.sh [ci|long|all|TEST...]
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-$root/build/tb}
sim=$build/obj/sq_tb_top
logs=$build/logs
jobs=${JOBS:-$(nproc)}
seed=${SEED:-1}

ci_tests="ul_full ul_full_backpressure smoke regs ul_antennas ul_layers ul_groups ul_symbols ul_ring ul_random ul_zf ul_zero_channel
  ul_singular desc_invalid admission ul_backpressure reset_mid_job abort err_sample_read err_sample_write
  err_record_write err_desc_read err_status_write"
long_tests="ul_full ul_full_backpressure"
case_dir=$root/dv/tests/cases/top
for file in "$case_dir"/*.txt; do
  [ -e "$file" ] && ci_tests="$ci_tests case_$(basename "$file" .txt)"
done

case "${1:-all}" in
  ci) tests=$ci_tests ;;
  long) tests=$long_tests ;;
  all) tests="$ci_tests" ;;
  *) tests="$*" ;;
esac

if [ ! -x "$sim" ]; then
  echo "simulator $sim not built"
  echo "0 passed, 1 failed"
  exit 1
fi

mkdir -p "$logs"
run_one() {
  local test=$1
  "$sim" +test="$test" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    > "$logs/$test.log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS $test " "$logs/$test.log"; then
    echo "PASS $test $(grep -m1 -o '([0-9]* errors, [0-9]* cycles)' "$logs/$test.log")"
  else
    echo "FAIL $test (exit $rc, log $logs/$test.log)"
  fi
}
export -f run_one
export sim logs seed
export SQ_CASE_DIR=$case_dir

start=$(date +%s)
results=$(printf '%s\n' $tests | xargs -P "$jobs" -I{} bash -c 'run_one {}')
echo "$results" | sort -k2
passed=$(echo "$results" | grep -c '^PASS' || true)
failed=$(echo "$results" | grep -c '^FAIL' || true)
echo "suite time $(( $(date +%s) - start )) s"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
