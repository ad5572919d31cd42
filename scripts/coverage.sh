#!/usr/bin/env bash
# usage: coverage.sh [BUILD], after the top-level lists at D = 16 and D = 4 have run
set -euo pipefail

cd "$(dirname "$0")/.."
build=${1:-build}
out=$build/coverage
line_min=90
branch_min=90

shopt -s nullglob
d16=("$build"/tb/logs/*.cov "$build"/tb/sinr_rtl/*.cov)
d4=("$build"/tb4/logs/*.cov)
if [ ${#d16[@]} -eq 0 ] || [ ${#d4[@]} -eq 0 ]; then
  echo "coverage: no coverage files in $build/tb/logs or $build/tb4/logs, run the tb and tb4 suites first"
  exit 1
fi

rm -rf "$out"
mkdir -p "$out/runs"

# Verilator names a page after the module and its parameters, so a line of sq_array_drain would be
# two points, one per build. The parameter suffix is dropped, so a point is hit when either build hits it.
for file in "${d16[@]}" "${d4[@]}"; do
  suite=tb
  [[ $file == "$build"/tb4/* ]] && suite=tb4
  sed 's/\(page\x02v_[a-z_]*\/[A-Za-z0-9_]*\)__[A-Z][A-Za-z0-9_]*\x01/\1\x01/' "$file" \
    > "$out/runs/${suite}_$(basename "$file" .cov).dat"
done

verilator_coverage --write "$out/merged.dat" "$out"/runs/*.dat
verilator_coverage --report summary "$out/merged.dat" > "$out/summary.txt"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" > /dev/null
echo "coverage: ${#d16[@]} runs at D = 16, ${#d4[@]} at D = 4, annotated sources in $out/annotated"

# hit and total of one type from the summary, or nothing
counts() {
  sed -n "s/^ *$1 *: *[0-9.]*% *( *\([0-9]*\)\/ *\([0-9]*\)).*/\1\/\2/p" "$out/summary.txt"
}

status=0
for type in line branch covergroup; do
  pair=$(counts "$type")
  hit=${pair%/*}
  total=${pair#*/}
  if ! [[ $pair =~ ^[0-9]+/[0-9]+$ ]] || [ "$total" -eq 0 ]; then
    echo "FAIL coverage $type: no figure in $out/summary.txt"
    status=1
    continue
  fi
  case $type in
    line) need=$line_min ;;
    branch) need=$branch_min ;;
    *) need=100 ;;
  esac
  percent=$(awk -v h="$hit" -v t="$total" 'BEGIN { printf "%.1f", 100 * h / t }')
  if [ $((hit * 100)) -ge $((need * total)) ]; then
    echo "PASS coverage $type $hit of $total ($percent %, at least $need % required)"
  else
    echo "FAIL coverage $type $hit of $total ($percent %, at least $need % required)"
    status=1
  fi
done

# every bin of the test plan must be hit
tr '\001\002' '|=' < "$out/merged.dat" | awk '/\|t=covergroup\|/ && $NF == 0' |
  sed -n "s/.*|h=\([^|']*\).*/unhit bin \1/p" | sort
exit $status
