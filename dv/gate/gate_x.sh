#!/usr/bin/env bash
# usage: gate_x.sh NETLIST_LIST
set -eu -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
list=$(realpath "$1")
build=$(cd "$root" && realpath -m "${BUILD:-build}")/gate_x
cells=${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}/platforms/asap7/verilog/stdcell
mkdir -p "$build"
cd "$root"

# Units named in GATE_X_STUBS are left out as empty modules, whose outputs float. The gates read a
# floating input as X, so outputs known with a unit left out are known with its netlist too.
stubs=${GATE_X_STUBS:-}
netlists=()
while read -r file; do
  unit=$(basename "$(dirname "$(dirname "$file")")")
  unit=${unit%_d*}
  if [[ " $stubs " == *" $unit "* ]]; then
    continue
  fi
  [ -s "$file" ] || { echo "FAIL gate_x (no netlist $file)"; exit 1; }
  netlists+=("$file")
done < "$list"
if [ -n "$stubs" ]; then
  yosys -q -p "read_verilog $(dirname "$list")/ports.v; select $(printf '=%s ' $stubs); \
    write_verilog -selected -noattr $build/stubs.v"
  netlists+=("$build/stubs.v")
  echo "units left out as empty modules: $stubs"
fi

rm -f "$build/sim.vvp"

# Icarus starts every net and register at X; the platform's cell models keep X through gates
/usr/bin/time -v -o "$build/time_compile.txt" iverilog -g2012 -o "$build/sim.vvp" -s sq_gate_x_tb \
  rtl/sq_pkg.sv "$cells"/*RVT*.v "$cells"/empty.v dv/gate/macros/*.sv "${netlists[@]}" \
  dv/gate/sq_gate_x_tb.sv 2>&1 | grep -v '^.*: sorry: ifnone with an edge-sensitive path' || true
[ -s "$build/sim.vvp" ] || { echo "FAIL gate_x (compile)"; exit 1; }
grep -E 'Maximum resident|Elapsed' "$build/time_compile.txt"

/usr/bin/time -v -o "$build/time_run.txt" vvp -n "$build/sim.vvp" | tee "$build/run.log"
grep -E 'Maximum resident|Elapsed' "$build/time_run.txt"
grep -q '^PASS gate_x' "$build/run.log"
