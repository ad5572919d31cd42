#!/usr/bin/env bash
# usage: syn/report.sh unit WORK_HOME UNIT | top WORK_HOME | synth WORK_HOME UNIT[:COPIES]... |
#        pnr WORK_HOME RUN TOP
set -euo pipefail

mode=$1
work=$2
shift 2
failed=0

fail() {
  echo "report: $*" >&2
  failed=1
}

need() {
  [[ -s $1 ]] || { echo "report: missing or empty $1" >&2; exit 1; }
}

# value of KEY in a key-value report, or a failure when absent
field() {
  local value
  value=$(awk -v key="$2" '$1 == key { print $2 }' "$1" | tail -n 1)
  [[ -n $value ]] || { echo "report: no $2 in $1" >&2; exit 1; }
  echo "$value"
}

# area in um2 from report_design_area
area() {
  local value
  value=$(awk '$1 == "Design" && $2 == "area" { print $3 }' "$1")
  [[ -n $value ]] || { echo "report: no design area in $1" >&2; exit 1; }
  echo "$value"
}

# peak memory in GB and wall time from /usr/bin/time -v
usage() {
  local rss wall
  need "$1"
  rss=$(awk -F': ' '/Maximum resident set size/ { print $2 }' "$1")
  wall=$(awk -F': ' '/Elapsed \(wall clock\)/ { print $2 }' "$1")
  [[ -n $rss && -n $wall ]] || { echo "report: no memory or time in $1" >&2; exit 1; }
  awk -v k="$rss" -v w="$wall" 'BEGIN { printf "%.1f GB %s", k / 1048576, w }'
}

# one metric of the flow's JSON record of a step, or a failure when absent
metric() {
  local value
  need "$1"
  value=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))[sys.argv[2]])' "$1" "$2" \
    2>/dev/null) || { echo "report: no $2 in $1" >&2; exit 1; }
  echo "$value"
}

# first two levels of an instance path name the unit
unit_of() {
  local name=${1#\\}
  name=${name%%/*}
  case $name in
    u_*.*) echo "${name%.*}" | cut -d. -f1-2 ;;
    *) echo "$top_name" ;;
  esac
}

# top paths of a report_checks listing as slack, startpoint and endpoint
paths() {
  awk '
    /^Startpoint:/ { start = $2 }
    /^Endpoint:/ { end = $2 }
    /slack \(/ { print $1, start, end }
  ' "$1"
}

list_paths() {
  local rows
  rows=$(paths "$1")
  [[ -n $rows ]] || { echo "report: no paths in $1" >&2; exit 1; }
  while read -r slack start end; do
    printf '%10s  %-28s %s -> %s\n' "$slack" "$(unit_of "$end")" "$start" "$end"
  done <<< "$rows"
}

# a model of the run for the whole-design timing, unless the run is read there as a netlist
models() {
  [[ " ${SQ_NETLIST_UNITS-} " == *" $2 "* ]] && return 0
  need "$1/model_$3.lib"
  grep -q "cell (\"$2\")" "$1/model_$3.lib" || { echo "report: no cell $2 in $1/model_$3.lib" >&2; exit 1; }
}

# slack, start unit, end unit, startpoint and endpoint of the path table of top.tcl
unit_paths() {
  local rows
  rows=$(awk -v check="$2" '$1 == check { printf "%10s  %-16s %-16s %s -> %s\n", $2, $3, $4, $5, $6 }' "$1")
  [[ -n $rows ]] || { echo "report: no $2 paths in $1" >&2; exit 1; }
  echo "$rows"
}

# endpoints, worst slack and the largest delay in the start unit, the glue and the end unit
pairs() {
  local rows
  rows=$(awk '$1 == "pair" { printf "%-16s %-16s %9s %10s %10s %10s %10s\n", $2, $3, $4, $5, $6, $7, $8 }' "$1" |
    sort -k4,4g)
  [[ -n $rows ]] || { echo "report: no unit pairs in $1" >&2; exit 1; }
  printf '%-16s %-16s %9s %10s %10s %10s %10s\n' start end paths slack launch between capture
  echo "$rows"
}

# A unit without a model fails the whole design, whatever the slack of the paths that remain, and
# so does a warning on a netlist, which can mean a port that was left unconnected at the link.
top_checks() {
  local slack unit log=$work/logs/asap7/sq_top_glue_d16/base/sta_top.log
  need "$log"
  grep -E '^Warning [0-9]+: .*\.v line' "$log" | grep -v '^Warning 198:' | head -n 5 >&2 &&
    fail "warnings on the netlists in $log"
  for unit in $(awk '$1 == "missing" { print $2 }' "$1/design.rpt"); do
    fail "no model or netlist of $unit in the whole-design timing"
  done
  for corner in WC BC; do
    slack=$(field "$1/slack_$corner.rpt" setup_wns)
    awk -v s="$slack" 'BEGIN { exit !(s < 0) }' && fail "whole design setup_wns $slack at $corner"
  done
  reset_checks "$1"
  return 0
}

# The reset must reach every unit instance through a timed path and meet setup and hold there, at
# both corners, so a reset cut by an exception or lost at a link fails.
reset_checks() {
  local corner file count check slack instance setup hold
  for corner in WC BC; do
    file=$1/reset_$corner.rpt
    need "$file"
    count=$(field "$file" reset_setup_endpoints)
    if ((count == 0)); then
      fail "no timed path from i_rst_n at $corner"
      continue
    fi
    for check in setup hold; do
      slack=$(field "$file" reset_${check}_wns)
      awk -v s="$slack" 'BEGIN { exit !(s < 0) }' && fail "reset ${check}_wns $slack at $corner"
    done
    for instance in $(awk '$1 == "model" || $1 == "netlist" { print $2 }' "$1/design.rpt"); do
      read -r setup hold < <(awk -v i="$instance" '$1 == "reset_pin" && $2 == i { print $3, $4 }' \
        "$file") || true
      if [[ -z $hold ]]; then
        fail "no reset pin of $instance in $file"
      elif [[ $setup == none || $hold == none ]]; then
        fail "no timed reset path through $instance at $corner"
      else
        for slack in "$setup" "$hold"; do
          number "reset of $instance" "$slack" > /dev/null
          awk -v s="$slack" 'BEGIN { exit !(s < 0) }' &&
            fail "reset of $instance has slack $slack at $corner"
        done
      fi
    done
  done
  return 0
}

# endpoints and worst slack of the reset, then its worst path through every unit instance
reset_rows() {
  local corner file
  echo "reset from i_rst_n, each stage charged with its wire delay (ps)"
  printf '%-6s %9s %10s %10s  %s\n' corner endpoints setup_wns hold_wns 'worst setup path'
  for corner in WC BC; do
    file=$1/reset_$corner.rpt
    need "$file"
    printf '%-6s %9s %10s %10s  %s\n' "$corner" "$(field "$file" reset_setup_endpoints)" \
      "$(field "$file" reset_setup_wns)" "$(field "$file" reset_hold_wns)" \
      "$(awk '$1 == "reset_setup_worst" { print $2, "->", $3 }' "$file")"
  done
  echo
  printf '%-28s %10s %10s %10s %10s\n' instance setup_WC hold_WC setup_BC hold_BC
  join <(awk '$1 == "reset_pin" { print $2, $3, $4 }' "$1/reset_WC.rpt" | sort) \
    <(awk '$1 == "reset_pin" { print $2, $3, $4 }' "$1/reset_BC.rpt" | sort) |
    awk '{ printf "%-28s %10s %10s %10s %10s\n", $1, $2, $3, $4, $5 }'
}

# A figure is taken into a variable before it is printed, so that a missing one stops the script.
slack_row() {
  local file corner check value row
  row=$(printf '%-16s' "$1")
  for check in setup hold; do
    for corner in WC BC; do
      file=$2/slack_$corner.rpt
      need "$file"
      value=$(field "$file" ${check}_wns)
      row+=$(printf ' %10s' "$value")
      value=$(field "$file" ${check}_tns)
      row+=$(printf ' %11s' "$value")
    done
  done
  echo "$row"
}

internal_row() {
  local file corner value row
  row=$(printf '%-16s' "$1")
  for corner in WC BC; do
    file=$2/internal_$corner.rpt
    need "$file"
    value=$(field "$file" setup_wns)
    row+=$(printf ' %10s' "$value")
    value=$(field "$file" setup_tns)
    row+=$(printf ' %11s' "$value")
  done
  echo "$row"
}

slack_head() {
  printf '%-16s %10s %11s %10s %11s %10s %11s %10s %11s\n' run setup_wns setup_tns \
    setup_wns setup_tns hold_wns hold_tns hold_wns hold_tns
  printf '%-16s %22s %22s %22s %22s\n' '' 'WC (ps)' 'BC (ps)' 'WC (ps)' 'BC (ps)'
}

# true when two figures in ps agree to the 0.1 ps of the reports
same() {
  awk -v a="$1" -v b="$2" 'BEGIN { d = a - b; exit !(d < 0.051 && d > -0.051) }'
}

# a figure in ps, or a failure
number() {
  [[ $2 =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || { echo "report: no figure for $1 ($2)" >&2; exit 1; }
  echo "$2"
}

# The insertion delay of each corner with the port delays that the routed timing applied, and the
# run's own clock arrival range beside the worst setup slack and the worst hold slack at outputs.
port_budget() {
  local corner file clock figure earliest latest setup output
  echo
  echo "port budget per corner (ps): insertion delay, clock arrival at the run's sinks, slack"
  printf '%-6s %9s %9s %9s %9s %9s %9s %9s %9s %9s\n' corner insertion in_max in_min out_max \
    out_min earliest latest setup_wns out_hold
  for corner in WC BC; do
    file=$1/ports_$corner.rpt
    clock=$1/clock_$corner.rpt
    need "$file"
    need "$clock"
    figure=$(number insertion "$(field "$file" insertion)")
    earliest=$(number earliest "$(field "$clock" earliest)")
    latest=$(number latest "$(field "$clock" latest)")
    setup=$(field "$1/slack_$corner.rpt" setup_wns)
    output=$(awk '$1 == "output_hold_wns" { print $2 }' "$1/slack_$corner.rpt")
    printf '%-6s %9s %9s %9s %9s %9s %9s %9s %9s %9s\n' "$corner" "$figure" \
      "$(field "$file" input_max)" "$(field "$file" input_min)" "$(field "$file" output_max)" \
      "$(field "$file" output_min)" "$earliest" "$latest" "$setup" "${output:-none}"
  done
  for corner in WC BC; do
    awk '$1 == "earliest_pin" || $1 == "latest_pin" { printf "%s %s %s %s\n", corner, $1, $2, $3 }' \
      corner="$corner" "$1/clock_$corner.rpt"
  done
}

# Every port delay must be its SDC value moved by the figure of the run, on every port. A figure
# other than 0 must lie within the clock arrival range, and a run at figure 0, whose launch at the
# clock port flatters setup at its inputs and hold at its outputs by its own insertion delay, must
# keep more setup slack and more hold slack at its outputs than its latest arrival.
budget_checks() {
  local corner file key applied base ports all figure given shift earliest latest setup output
  for corner in WC BC; do
    file=$1/ports_$corner.rpt
    figure=$(field "$file" insertion)
    given=SQ_INSERTION_$corner
    same "$figure" "${!given:-0}" || fail "insertion at $corner is $figure, the run gives ${!given:-0}"
    for key in input_max input_min output_max output_min; do
      read -r applied base ports all < <(awk -v key=$key '$1 == key { print $2, $4, $6, $8 }' "$file") ||
        true
      [[ -n $all ]] || { echo "report: no $key in $file" >&2; exit 1; }
      shift=$figure
      [[ $key == output_* ]] && shift=-$figure
      if [[ $applied == mixed || $ports != "$all" ]] ||
        ! same "$applied" "$(awk -v b="$base" -v s="$shift" 'BEGIN { print b + s }')"; then
        fail "$key at $corner is $applied on $ports of $all ports, not $base moved by $shift"
      fi
    done
    earliest=$(field "$1/clock_$corner.rpt" earliest)
    latest=$(field "$1/clock_$corner.rpt" latest)
    if ! same "$figure" 0; then
      awk -v f="$figure" -v e="$earliest" -v l="$latest" 'BEGIN { exit !(f < e || f > l) }' &&
        fail "insertion $figure at $corner outside the clock arrival range $earliest to $latest"
    else
      setup=$(field "$1/slack_$corner.rpt" setup_wns)
      output=$(field "$1/slack_$corner.rpt" output_hold_wns)
      awk -v s="$setup" -v l="$latest" 'BEGIN { exit !(s <= l) }' &&
        fail "setup_wns $setup at $corner with insertion 0 does not exceed the latest arrival $latest"
      awk -v s="$output" -v l="$latest" 'BEGIN { exit !(s <= l) }' &&
        fail "hold at outputs $output at $corner with insertion 0 does not exceed the latest arrival $latest"
    fi
  done
  return 0
}

# one run, full summary with its worst paths
report_run() {
  local timing=$1 cells um2
  need "$timing/design.rpt"
  cells=$(field "$timing/design.rpt" instances)
  um2=$(area "$timing/design.rpt")
  echo "design $nick"
  echo "instances $cells"
  echo "area $um2 um2"
  awk '$1 == "macro" { printf "macro %s %d\n", $2, $3 }' "$timing/design.rpt"
  echo
  slack_head
  slack_row "$top_name" "$timing"
  for corner in WC BC; do
    for check in setup hold; do
      need "$timing/${check}_paths_$corner.rpt"
      echo
      echo "worst $check paths at $corner (slack ps, unit, startpoint, endpoint)"
      list_paths "$timing/${check}_paths_$corner.rpt"
    done
  done
}

# whole design, with the start and end unit of its worst paths
report_top() {
  local timing=$1 cells um2 row wns tns corner check synth_use sta_use
  need "$timing/design.rpt"
  echo "glue of sq_top and sq_array, timed with a model of every run"
  cells=$(field "$timing/design.rpt" instances)
  um2=$(field "$timing/design.rpt" area)
  echo "instances $cells"
  echo "area $um2 um2"
  awk '$1 == "model" || $1 == "netlist" { print $1, $2, $3; n++ }
    $1 == "missing" { print "no model or netlist of", $2, "(its paths are not timed)"; n++ }
    END { if (!n) exit 1 }' "$timing/design.rpt" ||
    { echo "report: no units in $timing/design.rpt" >&2; exit 1; }
  echo
  echo "whole design, ports of sq_top with the port delays of the SDC"
  slack_head
  slack_row sq_top "$timing"
  echo
  echo "paths between units, without the ports of sq_top"
  printf '%-16s %10s %11s %10s %11s\n' '' setup_wns setup_tns setup_wns setup_tns
  printf '%-16s %22s %22s\n' '' 'WC (ps)' 'BC (ps)'
  row=$(printf '%-16s' sq_top)
  for corner in WC BC; do
    need "$timing/inter_$corner.rpt"
    wns=$(field "$timing/inter_$corner.rpt" setup_wns)
    tns=$(field "$timing/inter_$corner.rpt" setup_tns)
    row+=$(printf ' %10s %11s' "$wns" "$tns")
  done
  echo "$row"
  for corner in WC BC; do
    for check in setup hold; do
      need "$timing/paths_$corner.rpt"
      echo
      echo "worst $check paths at $corner (slack ps, start unit, end unit, startpoint, endpoint)"
      unit_paths "$timing/paths_$corner.rpt" $check
    done
    echo
    echo "worst setup paths between units at $corner"
    unit_paths "$timing/inter_$corner.rpt" setup
    echo
    echo "pairs of units at $corner from the worst path of every endpoint (ps)"
    pairs "$timing/inter_$corner.rpt"
  done
  echo
  reset_rows "$timing"
  synth_use=$(usage "$timing/time_synth.txt")
  sta_use=$(usage "$timing/time_sta.txt")
  echo
  echo "synthesis $synth_use, timing $sta_use"
}

case $mode in
  unit)
    top_name=${1:?unit name}
    nick=${top_name}_d16
    timing=$work/timing/$top_name
    {
      report_run "$timing"
      for corner in WC BC; do
        file=$timing/internal_$corner.rpt
        need "$file"
        wns=$(field "$file" setup_wns)
        tns=$(field "$file" setup_tns)
        echo
        echo "worst register-to-register setup paths at $corner, wns $wns tns $tns"
        list_paths "$file"
        models "$timing" "$top_name" "$corner"
      done
      synth_use=$(usage "$timing/time_synth.txt")
      sta_use=$(usage "$timing/time_sta.txt")
      echo
      echo "synthesis $synth_use, timing $sta_use"
    } | tee "$timing/summary.txt"
    ;;

  top)
    timing=$work/timing/sq_top
    report_top "$timing" | tee "$timing/summary.txt"
    top_checks "$timing"
    ;;

  synth)
    (($# > 0)) || { echo "report: no units" >&2; exit 1; }
    summary=$work/summary.txt
    {
      echo "slack per run, ports with the port delays of the SDC"
      slack_head
      for entry in "$@"; do
        slack_row "${entry%%:*}" "$work/timing/${entry%%:*}"
      done

      echo
      echo "register-to-register setup slack per run"
      printf '%-16s %10s %11s %10s %11s\n' run setup_wns setup_tns setup_wns setup_tns
      printf '%-16s %22s %22s\n' '' 'WC (ps)' 'BC (ps)'
      for entry in "$@"; do
        internal_row "${entry%%:*}" "$work/timing/${entry%%:*}"
        for corner in WC BC; do
          models "$work/timing/${entry%%:*}" "${entry%%:*}" $corner
        done
      done

      echo
      report_top "$work/timing/sq_top"

      echo
      echo "cells and area per unit, with peak memory and wall time of synthesis and timing"
      printf '%-16s %6s %9s %10s %9s %10s\n' unit copies cells area_um2 all_cells all_um2
      total_cells=0
      total_area=0
      for entry in "$@"; do
        unit=${entry%%:*}
        copies=1
        [[ $entry == *:* ]] && copies=${entry#*:}
        timing=$work/timing/$unit
        need "$timing/design.rpt"
        cells=$(field "$timing/design.rpt" instances)
        um2=$(area "$timing/design.rpt")
        all_um2=$(awk -v a="$um2" -v c="$copies" 'BEGIN { printf "%.0f", a * c }')
        total_cells=$((total_cells + cells * copies))
        total_area=$(awk -v a="$total_area" -v b="$all_um2" 'BEGIN { printf "%.0f", a + b }')
        synth_use=$(usage "$timing/time_synth.txt")
        sta_use=$(usage "$timing/time_sta.txt")
        printf '%-16s %6d %9d %10.0f %9d %10d  %s, %s\n' "$unit" "$copies" "$cells" "$um2" \
          $((cells * copies)) "$all_um2" "$synth_use" "$sta_use"
      done
      timing=$work/timing/sq_top
      need "$timing/design.rpt"
      cells=$(field "$timing/design.rpt" instances)
      um2=$(field "$timing/design.rpt" area)
      total_cells=$((total_cells + cells))
      total_area=$(awk -v a="$total_area" -v b="$um2" 'BEGIN { printf "%.0f", a + b }')
      synth_use=$(usage "$timing/time_synth.txt")
      sta_use=$(usage "$timing/time_sta.txt")
      printf '%-16s %6d %9d %10.0f %9d %10.0f  %s, %s\n' glue 1 "$cells" "$um2" "$cells" "$um2" \
        "$synth_use" "$sta_use"
      printf '%-16s %6s %9s %10s %9d %10d\n' total '' '' '' "$total_cells" "$total_area"

      echo
      echo "macros per unit"
      for entry in "$@"; do
        awk -v unit="${entry%%:*}" '$1 == "macro" { printf "%-16s %-22s %4d\n", unit, $2, $3; n++ }
          END { if (!n) printf "%-16s none\n", unit }' "$work/timing/${entry%%:*}/design.rpt"
      done
    } | tee "$summary"

    # A run's own ports are timed in the whole design, so a run is judged on its internal paths.
    for entry in "$@"; do
      for corner in WC BC; do
        slack=$(field "$work/timing/${entry%%:*}/internal_$corner.rpt" setup_wns)
        awk -v s="$slack" 'BEGIN { exit !(s < 0) }' && fail "${entry%%:*} setup_wns $slack at $corner"
      done
    done
    top_checks "$work/timing/sq_top"
    ;;

  pnr)
    nick=${1:?run name}
    top_name=${2:?top module}
    timing=$work/timing/$nick
    logs=$work/logs/asap7/$nick/base
    report_run "$timing" | tee "$timing/summary.txt"
    need "$timing/route.rpt"
    unrouted=$(field "$timing/route.rpt" unrouted_nets)
    need "$timing/parasitics.rpt"
    unannotated=$(field "$timing/parasitics.rpt" unannotated_loaded)
    cells=$(metric "$logs/5_1_grt.json" globalroute__design__instance__count__stdcell)
    macros=$(metric "$logs/5_1_grt.json" globalroute__design__instance__count__macros)
    utilization=$(metric "$logs/5_1_grt.json" globalroute__design__instance__utilization)
    drc=$(metric "$logs/5_2_route.json" detailedroute__route__drc_errors)
    flow_use=$(usage "$timing/time_flow.txt")
    sta_use=$(usage "$timing/time_sta.txt")
    {
      echo
      echo "standard cells $cells, macros $macros"
      awk -v u="$utilization" 'BEGIN { printf "utilization %.1f %%\n", 100 * u }'
      echo "unrouted nets $unrouted"
      echo "loaded drivers without parasitics $unannotated"
      echo "router drc violations $drc"
      echo "flow $flow_use, timing $sta_use"
    } | tee -a "$timing/summary.txt"
    port_budget "$timing" | tee -a "$timing/summary.txt"
    budget_checks "$timing"
    [[ $unrouted -eq 0 ]] || fail "$unrouted nets are not routed"
    [[ $unannotated -eq 0 ]] || fail "$unannotated loaded drivers have no parasitics"
    [[ $drc -eq 0 ]] || fail "$drc router DRC violations"
    for corner in WC BC; do
      for check in setup_wns hold_wns; do
        slack=$(field "$timing/slack_$corner.rpt" $check)
        awk -v s="$slack" 'BEGIN { exit !(s < 0) }' && fail "$check $slack at $corner"
      done
    done
    ;;

  *)
    echo "report: unknown mode $mode" >&2
    exit 1
    ;;
esac

exit $failed
