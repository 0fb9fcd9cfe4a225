#!/usr/bin/env bash
# one line per unit from the flow's reports; fails if a unit is incomplete
set -u
work=$1
shift
status=0
printf '%-8s %7s %6s %5s %9s %9s %9s %9s\n' unit cells macros drc wc_setup wc_hold bc_setup bc_hold
for unit in "$@"; do
  base=$work/$unit
  report=$base/reports/asap7/$unit/base/6_corners.rpt
  final=$base/logs/asap7/$unit/base/6_report.json
  route=$base/logs/asap7/$unit/base/5_2_route.json
  if [ ! -f "$report" ] || [ ! -f "$final" ] || [ ! -f "$route" ]; then
    echo "$unit: no final reports in $base"
    status=1
    continue
  fi
  cells=$(jq '.["finish__design__instance__count__stdcell"]' "$final")
  macros=$(jq '.["finish__design__instance__count__macros"]' "$final")
  drc=$(jq '.["detailedroute__route__drc_errors"]' "$route")
  slack() { awk -v c="$1" -v k="$2" '$1 == c && $2 == k { if (m == "" || $4 < m) m = $4 } END { print (m == "" ? "none" : m) }' "$report"; }
  line=$(printf '%-8s %7s %6s %5s %9s %9s %9s %9s' "$unit" "$cells" "$macros" "$drc" \
    "$(slack WC setup)" "$(slack WC hold)" "$(slack BC setup)" "$(slack BC hold)")
  echo "$line"
  if [ "$drc" != "0" ] || echo "$line" | grep -q -e ' -[0-9]' -e none; then
    status=1
  fi
done
exit $status
