#!/usr/bin/env bash
# one line per unit from the flow's reports; fails on a missing or unparsed
# report and on a unit that misses sign-off
# usage: syn/pnr/report.sh unit...
set -uo pipefail
cd "$(dirname "$0")/../.."

[ "$#" -gt 0 ] || { echo "no unit given"; exit 1; }

status=0
fail() {
  echo "$unit: $1"
  status=1
}

metric() {
  sed -n -E "s/^[[:space:]]*\"$1\":[[:space:]]*([-0-9.eE+]+),?$/\1/p" "$2" | tail -n 1
}

for unit in "$@"; do
  work=build/pnr/$unit
  logs=$work/logs/asap7/$unit/base
  signoff=$work/reports/asap7/$unit/base/6_jv_signoff.rpt
  missing=0
  for file in "$logs/6_report.json" "$logs/5_2_route.json" "$signoff" "$work/rtl.txt"; do
    [ -s "$file" ] || { fail "missing $file"; missing=1; }
  done
  [ "$missing" = 0 ] || continue

  cells=$(metric finish__design__instance__count__stdcell "$logs/6_report.json")
  macros=$(metric finish__design__instance__count__macros "$logs/6_report.json")
  util=$(metric finish__design__instance__utilization "$logs/6_report.json")
  drc=$(metric detailedroute__route__drc_errors "$logs/5_2_route.json")
  unrouted=$(sed -n -E 's/^unrouted nets ([0-9]+)$/\1/p' "$signoff")
  slacks=()
  for corner in WC BC; do
    line=$(grep -E "^$corner setup -?[0-9.]+ hold -?[0-9.]+$" "$signoff")
    slacks+=($(echo "$line" | awk '{print $3, $5}'))
  done
  minutes=$(cat "$logs"/*.log | sed -n -E 's/^Elapsed time: ([0-9:.]+).*/\1/p' |
    awk -F: '{s += (NF == 3) ? $1 * 3600 + $2 * 60 + $3 : $1 * 60 + $2} END {printf "%.0f", s / 60}')
  commit=$(sed -n 's/^commit //p' "$work/rtl.txt" | cut -c1-10)
  rtl=$(sed -n 's/^rtl //p' "$work/rtl.txt" | grep -v tree)
  defines=$(sed -n 's/^defines //p' "$work/rtl.txt")
  for value in "$cells" "$macros" "$util" "$drc" "$unrouted" "$commit" "$rtl" "${slacks[3]:-}"; do
    [ -n "$value" ] || { fail "unparsed report"; continue 2; }
  done

  routed=yes
  [ "$unrouted" = 0 ] || routed=no
  verdict=met
  if [ "$routed" = no ] || [ "$drc" != 0 ] || echo "${slacks[@]}" | grep -q -- '-'; then
    verdict=MISSED
    status=1
  fi
  printf '%s: %s cells, %s macros, utilization %.0f%%, routed %s, %s DRC, WC setup %s hold %s ps, BC setup %s hold %s ps, %s min, rtl %s (%s)%s: %s\n' \
    "$unit" "$cells" "$macros" "$(awk -v u="$util" 'BEGIN {print u * 100}')" "$routed" "$drc" "${slacks[@]}" "$minutes" \
    "$commit" "$rtl" "${defines:+, $defines}" "$verdict"
done
exit $status
