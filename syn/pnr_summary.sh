#!/usr/bin/env bash
# one line per unit from the flow's reports; fails if a unit is incomplete
set -u
work=$1
shift
status=0
printf '%-8s %-8s %7s %6s %5s %9s %9s %9s %9s %5s %4s\n' unit size cells macros drc \
  wc_setup wc_hold bc_setup bc_hold min cores
for unit in "$@"; do
  base=$work/$unit
  report=$base/reports/asap7/$unit/base/6_corners.rpt
  final=$base/logs/asap7/$unit/base/6_report.json
  route=$base/logs/asap7/$unit/base/5_2_route.json
  defines=$base/defines.txt
  run=$base/run.txt
  missing=""
  for file in "$report" "$final" "$route" "$defines" "$run"; do
    [ -s "$file" ] || missing="$missing $(basename "$file")"
  done
  if [ -n "$missing" ]; then
    echo "$unit: missing$missing in $base"
    status=1
    continue
  fi
  size=release
  grep -q -- '-D PD_REDUCED' "$defines" && size=reduced
  cells=$(jq '.["finish__design__instance__count__stdcell"]' "$final")
  macros=$(jq '.["finish__design__instance__count__macros"]' "$final")
  drc=$(jq '.["detailedroute__route__drc_errors"]' "$route")
  read -r cores seconds < "$run"
  slack() { awk -v c="$1" -v k="$2" '$1 == c && $2 == k { if (m == "" || $4 < m) m = $4 } END { print (m == "" ? "none" : m) }' "$report"; }
  line=$(printf '%-8s %-8s %7s %6s %5s %9s %9s %9s %9s %5s %4s' "$unit" "$size" "$cells" "$macros" "$drc" \
    "$(slack WC setup)" "$(slack WC hold)" "$(slack BC setup)" "$(slack BC hold)" \
    "$(( (seconds + 30) / 60 ))" "$cores")
  echo "$line"
  if [ "$drc" != "0" ] || echo "$line" | grep -q -e ' -[0-9]' -e none -e null; then
    status=1
  fi
done
exit $status
