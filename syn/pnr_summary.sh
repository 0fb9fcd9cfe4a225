#!/usr/bin/env bash
# one line per unit from the flow's reports, failing on a missing report or a missed limit
set -u
work=$1
shift
status=0
stated=$(dirname "$0")/constraints.sdc
printf '%-8s %-8s %7s %6s %5s %9s %9s %9s %9s %5s %4s %6s %s\n' unit size cells macros drc \
  wc_setup wc_hold bc_setup bc_hold min cores period fault
for unit in "$@"; do
  base=$work/$unit
  report=$base/reports/asap7/$unit/base/6_corners.rpt
  final=$base/logs/asap7/$unit/base/6_report.json
  route=$base/logs/asap7/$unit/base/5_2_route.json
  route_log=$base/logs/asap7/$unit/base/5_2_route.log
  final_sdc=$base/results/asap7/$unit/base/6_final.sdc
  final_def=$base/results/asap7/$unit/base/6_final.def
  defines=$base/defines.txt
  run=$base/run.txt
  missing=""
  for file in "$report" "$final" "$route" "$route_log" "$final_sdc" "$final_def" "$defines" "$run" "$stated"; do
    [ -s "$file" ] || missing="$missing $(basename "$file")"
  done
  if [ -n "$missing" ]; then
    echo "$unit: missing$missing in $base"
    status=1
    continue
  fi
  fault=""
  size=release
  grep -q -- '-D PD_REDUCED' "$defines" && size=reduced
  cells=$(jq '.["finish__design__instance__count__stdcell"]' "$final")
  macros=$(jq '.["finish__design__instance__count__macros"]' "$final")
  drc=$(jq '.["detailedroute__route__drc_errors"]' "$route")
  for count in "$cells" "$macros" "$drc"; do
    [[ $count =~ ^[0-9]+$ ]] || fault="$fault,metrics"
  done
  [ "$drc" = "0" ] || fault="$fault,drc"
  read -r cores seconds < "$run"
  if [[ ${cores:-} =~ ^[0-9]+$ && ${seconds:-} =~ ^[0-9]+$ ]]; then
    minutes=$(( (seconds + 30) / 60 ))
  else
    minutes=none
    fault="$fault,run"
  fi

  # no metric counts unrouted or open nets. The route step stops on a net
  # with no wire (design_is_routed) and on a broken one (DRT-0206) before it
  # reports the design area, so its log must show that line and no error.
  if grep -q '^\[ERROR' "$route_log" \
    || ! awk '/Complete detail routing/ { done = 1 } done && /^Design area / { found = 1 } END { exit !found }' "$route_log"; then
    fault="$fault,route"
  fi

  # clock and port delays as timed, against the stated ones
  read -r period clocks unset < <(awk '
    FILENAME == ARGV[1] && $1 == "set" { stated[$2] = $3; next }
    FILENAME == ARGV[2] && $1 == "create_clock" {
      clock_count++
      for (i = 2; i < NF; i++) {
        if ($i == "-name") names = names (names == "" ? "" : ",") $(i + 1)
        if ($i == "-period") {
          if (period == "") period = $(i + 1) + 0
          if ($(i + 1) + 0 != stated["clock_period"] + 0) wrong_clock = 1
        }
      }
      if (match($0, /get_ports \{[^}]*\}/)) {
        split(substr($0, RSTART + 11, RLENGTH - 12), list, " ")
        for (p in list) clock_port[list[p]] = 1
      }
      next
    }
    FILENAME == ARGV[2] && ($1 == "set_input_delay" || $1 == "set_output_delay") {
      bound = ""
      for (i = 3; i <= NF; i++) if ($i == "-min" || $i == "-max") bound = substr($i, 2)
      if (match($0, /get_ports \{[^}]*\}/)) {
        split(substr($0, RSTART + 11, RLENGTH - 12), list, " ")
        for (p in list) delay[$1 " " bound " " list[p]] = $2 + 0
      }
      next
    }
    FILENAME == ARGV[3] && /^PINS / { pins = 1; next }
    FILENAME == ARGV[3] && /^END PINS/ { exit }
    pins && $1 == "-" {
      direction = use = ""
      for (i = 3; i < NF; i++) {
        if ($i == "DIRECTION") direction = $(i + 1)
        if ($i == "USE") use = $(i + 1)
      }
      if (use == "POWER" || use == "GROUND" || clock_port[$2]) next
      port_count++
      if (direction == "INPUT" || direction == "INOUT") {
        if (!(("set_input_delay min " $2) in delay) || delay["set_input_delay min " $2] != stated["input_min"] + 0 \
          || !(("set_input_delay max " $2) in delay) || delay["set_input_delay max " $2] != stated["input_max"] + 0) unset++
      }
      if (direction == "OUTPUT" || direction == "INOUT") {
        if (!(("set_output_delay min " $2) in delay) || delay["set_output_delay min " $2] != stated["output_min"] + 0 \
          || !(("set_output_delay max " $2) in delay) || delay["set_output_delay max " $2] != stated["output_max"] + 0) unset++
      }
      if (direction != "INPUT" && direction != "OUTPUT" && direction != "INOUT") unset++
    }
    END {
      if (!clock_count || wrong_clock || stated["clock_period"] == "") period = "none"
      if (!port_count || stated["input_min"] == "" || stated["input_max"] == "" \
        || stated["output_min"] == "" || stated["output_max"] == "") unset = "none"
      print period, (names == "" ? "none" : names), (unset == "" ? 0 : unset)
    }' "$stated" "$final_sdc" "$final_def")
  [[ ${period:-none} =~ ^[0-9.]+$ ]] || fault="$fault,clock"
  [ "${unset:-none}" = "0" ] || fault="$fault,ports"

  # every line must parse, and each corner and check must time the same path
  # groups with every clock among them, or a group lost from one would pass.
  if ! awk -v clocks="${clocks:-none}" '
    !($1 ~ /^(WC|BC)$/ && $2 ~ /^(setup|hold)$/ && $4 ~ /^-?[0-9]+(\.[0-9]+)?$/ && NF == 4) { bad = 1; next }
    { seen[$1 " " $2 " " $3] = 1; group[$3] = 1 }
    END {
      n = split(clocks, list, ",")
      for (i = 1; i <= n; i++) if (!(list[i] in group)) bad = 1
      for (g in group)
        for (c = 1; c <= 2; c++)
          for (k = 1; k <= 2; k++)
            if (!((substr("WCBC", 2 * c - 1, 2) " " (k == 1 ? "setup" : "hold") " " g) in seen)) bad = 1
      exit bad
    }' "$report"; then
    fault="$fault,corners"
  fi

  slack() { awk -v c="$1" -v k="$2" '$1 == c && $2 == k { if (m == "" || $4 + 0 < m + 0) m = $4 } END { print (m == "" ? "none" : m) }' "$report"; }
  wc_setup=$(slack WC setup)
  wc_hold=$(slack WC hold)
  bc_setup=$(slack BC setup)
  bc_hold=$(slack BC hold)
  for value in "$wc_setup" "$wc_hold" "$bc_setup" "$bc_hold"; do
    case $value in
      none) fault="$fault,corners" ;;
      -*) fault="$fault,slack" ;;
    esac
  done

  fault=$(echo "${fault#,}" | tr ',' '\n' | awk 'NF && !seen[$0]++' | paste -sd, -)
  printf '%-8s %-8s %7s %6s %5s %9s %9s %9s %9s %5s %4s %6s %s\n' "$unit" "$size" "$cells" "$macros" "$drc" \
    "$wc_setup" "$wc_hold" "$bc_setup" "$bc_hold" "$minutes" "$cores" "${period:-none}" "${fault:--}"
  [ -z "$fault" ] || status=1
done
exit $status
