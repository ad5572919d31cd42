#!/usr/bin/env bash
# usage: gate.sh NETLIST_LIST [TEST...]
set -eu -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
list=$(realpath "$1")
shift
tests=${*:-gate_smoke}
build=$(cd "$root" && realpath -m "${BUILD:-build}")/gate
lib=${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}/platforms/asap7/lib/NLDM
mkdir -p "$build"
cd "$root"

# cell models from the slow-corner Liberty views that synthesis maps to
reads=""
for file in "$lib"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_2*.lib*; do
  reads="$reads read_liberty -ignore_miss_func $file;"
done
yosys -q -l "$build/cells.log" -p "$reads opt_clean; write_verilog -noattr $build/cells.v"

# The whole block is the glue netlist with every unit's netlist. GATE_UNITS instead names the
# units taken as netlists inside the RTL of the rest, which keeps the testbench's taps and bound
# properties on the RTL units.
units=${GATE_UNITS:-}
netlists=()
while read -r file; do
  unit=$(basename "$(dirname "$(dirname "$file")")")
  unit=${unit%_d*}
  if [ -n "$units" ] && [[ " $units " != *" $unit "* ]]; then
    continue
  fi
  [ -s "$file" ] || { echo "FAIL gate (no netlist $file)"; exit 1; }
  netlists+=("$file")
done < "$list"
pkgs=("$root"/rtl/sq_pkg.sv "$root"/rtl/sq_array_pkg.sv "$root"/rtl/sq_gj_pkg.sv)
if [ -n "$units" ]; then
  rtl=()
  for file in $(grep -v '^-' rtl/sq_top.f); do
    [[ " $units " == *" $(basename "$file" .sv) "* ]] || rtl+=("$root/$file")
  done
  sources=("${rtl[@]}" "$build/cells.v" "$root"/dv/gate/macros/*.sv "${netlists[@]}")
  # The RTL top passes D and GJ_LANES (at its default, which the netlists of sq_gj and sq_jobq
  # were synthesized with) to units whose netlists no longer have them, which is waived for those
  # messages alone. The monitors and bound properties reach into the units named in the loop.
  printf '%s\n' '`verilator_config' \
    "lint_off -rule PINNOTFOUND -file \"*rtl/sq_top.sv\" -match \"Parameter not found: 'D'\"" \
    "lint_off -rule PINNOTFOUND -file \"*rtl/sq_top.sv\" -match \"Parameter not found: 'LANES'\"" \
    "lint_off -rule PINNOTFOUND -file \"*rtl/sq_top.sv\" -match \"Parameter not found: 'GJ_LANES'\"" \
    > "$build/params.vlt"
  defines=-GD=4
  props=(TB_PROPS="$root/dv/tb/sq_tb_props.sv")
  for unit in sq_jobq sq_sched sq_array sq_gj sq_post sq_dma sq_hbuf; do
    if [[ " $units " == *" $unit "* ]]; then
      defines="-GD=4 +define+SQ_TB_NO_TAPS"
      props=(TB_PROPS=)
    fi
  done
  make_args=("DUT_PARAMS=$defines $build/params.vlt" "${props[@]}")
  echo "netlists of $units in the RTL of the rest"
else
  sources=("${pkgs[@]}" "$build/cells.v" "$root"/dv/gate/macros/*.sv "${netlists[@]}")
  make_args=("DUT_PARAMS=-GD=4 +define+SQ_TB_NETLIST" TB_PROPS=)
fi

# the top-level testbench at D = 4 with the netlists in place of the RTL
/usr/bin/time -v -o "$build/time_build.txt" make -s -C dv/tb BUILD="$build/tb" "${make_args[@]}" \
  RTL_ARGS="${sources[*]}" RTL_DEPS="${sources[*]}" COVERAGE_FLAGS= JOBS="${JOBS:-2}"
grep -E 'Maximum resident|Elapsed' "$build/time_build.txt"

BUILD="$build/tb" JOBS=1 bash dv/tb/run.sh $tests
