#!/usr/bin/env bash
# usage: syn/report.sh synth|pnr|unit WORK_HOME [UNIT]
set -euo pipefail

mode=$1
work=$2
case $mode in
  synth) nick=sq_top_d16 ;;
  pnr) nick=sq_top_d4 ;;
  unit) nick=${3:?unit name}_d16 ;;
  *) echo "report: unknown mode $mode" >&2; exit 1 ;;
esac
reports=$work/reports/asap7/$nick/base
logs=$work/logs/asap7/$nick/base
timing=$work/timing
summary=$work/summary.txt
top_name=sq_top
if [[ $mode == unit ]]; then
  timing=$work/timing/$3
  summary=$timing/summary.txt
  top_name=$3
fi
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

# first two levels of an instance path name the unit
unit_of() {
  local name=${1#\\}
  name=${name%%/*}
  case $name in
    u_*.*) echo "${name%.*}" | cut -d. -f1-2 ;;
    *) echo "$top_name" ;;
  esac
}

# top paths of a report_checks listing as slack, unit, startpoint and endpoint
paths() {
  awk '
    /^Startpoint:/ { start = $2 }
    /^Endpoint:/ { end = $2 }
    /slack \(/ { print $1, start, end }
  ' "$1"
}

need "$timing/design.rpt"
need "$timing/slack_WC.rpt"
need "$timing/slack_BC.rpt"
need "$timing/setup_paths_WC.rpt"
need "$timing/setup_paths_BC.rpt"
need "$timing/hold_paths_WC.rpt"
need "$timing/hold_paths_BC.rpt"

{
  echo "design $nick"
  echo "instances $(field "$timing/design.rpt" instances)"
  grep -m 1 '^Design area' "$timing/design.rpt" || { echo "report: no design area" >&2; exit 1; }

  if [[ $mode != pnr ]]; then
    need "$reports/synth_stat.txt"
    grep -E '^ +[0-9]+ +[0-9.eE+-]+ +cells$|Chip area' "$reports/synth_stat.txt" | head -n 2
    macros=$(awk '$3 ~ /^fake/ { printf "%8d  %s\n", $1, $3 }' "$reports/synth_stat.txt")
    if [[ -n $macros ]]; then
      printf 'macros\n%s\n' "$macros"
    else
      echo "macros none"
    fi
  fi

  printf '\n%-6s %12s %14s %12s %14s\n' corner setup_wns setup_tns hold_wns hold_tns
  for corner in WC BC; do
    file=$timing/slack_$corner.rpt
    printf '%-6s %12s %14s %12s %14s\n' "$corner" "$(field "$file" setup_wns)" \
      "$(field "$file" setup_tns)" "$(field "$file" hold_wns)" "$(field "$file" hold_tns)"
  done

  for corner in WC BC; do
    echo
    echo "worst setup paths at $corner (slack ps, unit, startpoint, endpoint)"
    rows=$(paths "$timing/setup_paths_$corner.rpt")
    [[ -n $rows ]] || { echo "report: no paths in setup_paths_$corner.rpt" >&2; exit 1; }
    while read -r slack start end; do
      printf '%10s  %-28s %s -> %s\n' "$slack" "$(unit_of "$end")" "$start" "$end"
    done <<< "$rows"
  done

  if [[ $mode != pnr ]]; then
    need "$timing/setup_paths_internal_WC.rpt"
    echo
    echo "worst register-to-register setup paths at WC"
    while read -r slack start end; do
      printf '%10s  %-28s %s -> %s\n' "$slack" "$(unit_of "$end")" "$start" "$end"
    done <<< "$(paths "$timing/setup_paths_internal_WC.rpt")"
  fi
} | tee "$summary"

# layout checks
if [[ $mode == pnr ]]; then
  need "$timing/route.rpt"
  need "$logs/5_2_route.log"
  unrouted=$(field "$timing/route.rpt" unrouted_nets)
  drc=$(grep -Eo 'Number of violations = [0-9]+' "$logs/5_2_route.log" | tail -n 1 | grep -Eo '[0-9]+$' || true)
  [[ -n $drc ]] || { echo "report: no violation count in 5_2_route.log" >&2; exit 1; }
  { echo; echo "unrouted nets $unrouted"; echo "router drc violations $drc"; } | tee -a "$summary"
  [[ $unrouted -eq 0 ]] || fail "$unrouted nets are not routed"
  [[ $drc -eq 0 ]] || fail "$drc router DRC violations"
  for corner in WC BC; do
    for check in setup_wns hold_wns; do
      slack=$(field "$timing/slack_$corner.rpt" $check)
      awk -v s="$slack" 'BEGIN { exit !(s < 0) }' && fail "$check $slack at $corner"
    done
  done
fi

exit $failed
