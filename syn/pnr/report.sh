#!/usr/bin/env bash
# usage: report.sh FLOW_DIR DESIGN_NICKNAME
# prints the figures of a finished layout and fails on a missing report, an unread figure or a missed check
set -euo pipefail
flow=$1 design=$2
reports=$flow/reports/asap7/$design/base
logs=$flow/logs/asap7/$design/base
corners="WC BC"
failed=0

die() {
  echo "report: $*" >&2
  exit 2
}

miss() {
  echo "missed: $*"
  failed=1
}

# one number from a metrics file of the flow, the last of a repeated key as a JSON reader takes it
metric() {
  local file=$1 key=$2 value
  [ -f "$file" ] || die "no $file"
  value=$(grep -o "\"$key\": *[-0-9.eE+]*" "$file" | tail -n 1 | sed "s/.*: *//")
  [[ $value =~ ^-?[0-9.]+([eE][-+]?[0-9]+)?$ ]] || die "no figure $key in $file"
  echo "$value"
}

# worst slack of a path report, which holds a path for each path group
slack() {
  local file=$1 value
  [ -f "$file" ] || die "no $file"
  value=$(sed -n 's/^ *\(-\{0,1\}[0-9.]*\) *slack (\(MET\|VIOLATED\)).*/\1/p' "$file" | sort -g | head -n 1)
  [[ $value =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || die "no slack in $file"
  echo "$value"
}

# timing at each corner
for corner in $corners; do
  setup=$(slack "$reports/6_setup_$corner.rpt")
  hold=$(slack "$reports/6_hold_$corner.rpt")
  printf '%-3s worst setup slack %9s ps, worst hold slack %9s ps\n' "$corner" "$setup" "$hold"
  awk -v s="$setup" 'BEGIN { exit !(s < 0) }' && miss "setup at $corner"
  awk -v h="$hold" 'BEGIN { exit !(h < 0) }' && miss "hold at $corner"
done

# l1d-facing outputs, which only the max delay of the port budget constrains
for corner in $corners; do
  file=$reports/6_l1d_ports_$corner.rpt
  [ -f "$file" ] || die "no $file"
  grep -q 'max_delay' "$file" || die "the l1d ports are not held to the port budget in $file"
  printf '%-3s l1d port budget slack %9s ps\n' "$corner" "$(slack "$file")"
done

# transition at the l1d-facing outputs against the one that the cache's constraints give their lsq-side inputs
transition_max=$(sed -n 's/^set lsq_transition_max \([0-9.]*\)$/\1/p' "$(dirname "$0")/../chl_l1d.sdc")
[[ $transition_max =~ ^[0-9]+(\.[0-9]+)?$ ]] || die "no lsq_transition_max in the cache's constraints"
for corner in $corners; do
  file=$reports/6_l1d_slew_$corner.rpt
  [ -f "$file" ] || die "no $file"
  ports=$(sed -n 's/^l1d outputs \([0-9]*\)$/\1/p' "$file")
  count=$(grep -c ' (out)$' "$file" || true)
  [ -n "$ports" ] && [ "$count" -eq "$ports" ] || die "$count paths for ${ports:-no} l1d outputs in $file"
  transition=$(grep ' (out)$' "$file" | awk '{ print $1 }' | sort -g | tail -n 1)
  [[ $transition =~ ^[0-9]+(\.[0-9]+)?$ ]] || die "unread transition in $file"
  printf '%-3s l1d port transition %8s ps at most, the cache takes %s ps\n' "$corner" "$transition" "$transition_max"
  awk -v t="$transition" -v m="$transition_max" 'BEGIN { exit !(t > m) }' && miss "l1d port transition at $corner"
done

# routing
drc=$(metric "$logs/5_2_route.json" detailedroute__route__drc_errors)
[ -f "$reports/6_wiring.rpt" ] || die "no $reports/6_wiring.rpt"
unrouted=$(sed -n 's/^unrouted nets \([0-9]*\)$/\1/p' "$reports/6_wiring.rpt")
nets=$(sed -n 's/^signal nets \([0-9]*\)$/\1/p' "$reports/6_wiring.rpt")
[ -n "$unrouted" ] && [ -n "$nets" ] && [ "$nets" -gt 0 ] || die "no net count in $reports/6_wiring.rpt"
echo "router violations $drc"
echo "unrouted nets $unrouted of $nets"
[ "${drc%.*}" -eq 0 ] || miss "router violations"
[ "$unrouted" -eq 0 ] || miss "unrouted nets"

# size
# cells without fillers, taps included
cells=$(metric "$logs/6_report.json" finish__design__instance__count__stdcell)
macros=$(metric "$logs/6_report.json" finish__design__instance__count__macros)
cell_area=$(metric "$logs/6_report.json" finish__design__instance__area__stdcell)
macro_area=$(metric "$logs/6_report.json" finish__design__instance__area__macros)
core=$(metric "$logs/6_report.json" finish__design__core__area)
awk -v c="$cells" -v m="$macros" -v a="$cell_area" -v b="$macro_area" -v k="$core" 'BEGIN {
  printf "cells %d and %d macros, area %.0f um2 (macros %.0f) in a core of %.0f um2, %.0f%% used\n", c, m, a + b, b, k,
    100 * (a + b) / k }'

# run time of the steps
times=$(grep -h '^Elapsed time: ' "$logs"/*.log | sed 's/^Elapsed time: \([0-9:.]*\)\[.*/\1/')
[ -n "$times" ] || die "no run time in $logs"
echo "$times" | awk -F: '
  !/^[0-9]+(:[0-9]+)*(\.[0-9]+)?$/ { bad = 1 }
  { seconds = 0; for (i = 1; i <= NF; i++) seconds = seconds * 60 + $i; total += seconds; steps++ }
  END { if (bad) exit 2; printf "run time %d min %d s over %d steps\n", total / 60, total % 60, steps }' ||
  die "unread run time in $logs"

[ "$failed" -eq 0 ] || { echo "layout fails"; exit 1; }
echo "layout passes"
