#!/usr/bin/env bash
# =============================================================================
# pnr_table.sh : table and sign-off gate of routed units
# =============================================================================
# Usage: pnr_table.sh build/pnr/<unit> ...
set -euo pipefail

status=0

fail() {
  echo "pnr_table: $*" >&2
  exit 1
}

# Missed criterion, the table goes on
miss() {
  echo "pnr_table: $unit: $*" >&2
  status=1
}

# Field of a "name value" file, never empty
field() {
  local value
  value=$(awk -v key="$2" '$1 == key { $1 = ""; sub(/^ +/, ""); print; exit }' "$1")
  [[ -n $value ]] || fail "no $2 in $1"
  echo "$value"
}

# Earliest and latest clock arrival at a register
insertion() {
  local early late
  read -r early late <<< "$(field "$1" "insertion_ps_$2")"
  [[ -n $late ]] || fail "no late insertion for $2 in $1"
  echo "$early to $late"
}

echo "| unit | size | cells | macros | core area (um2) | utilization (%) | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) | clock insertion WC (ps) | clock insertion BC (ps) | DRC | time (s) | memory (MB) | command |"
echo "|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|"

for work in "$@"; do
  run=$work/run.txt
  [[ -f $run ]] || fail "no $run"
  nickname=$(field "$run" nickname)
  report=$work/reports/asap7/$nickname/base/6_pnr.rpt
  route=$work/logs/asap7/$nickname/base/5_2_route.json
  usage=$work/usage.txt
  for file in "$report" "$route" "$usage"; do
    [[ -f $file ]] || fail "no $file"
  done

  # Router violations after the last iteration
  drc=$(grep -oE '"detailedroute__route__drc_errors": *[0-9]+' "$route" | tail -n 1 | grep -oE '[0-9]+$') \
    || fail "no DRC count in $route"

  read -r seconds kilobytes < <(tail -n 1 "$usage")
  [[ $kilobytes =~ ^[0-9]+$ ]] || fail "no run time and memory in $usage"

  # Each value is taken on its own line, so a missing field stops the script.
  unit=$(field "$run" unit)
  size=$(field "$run" size)
  values=("$unit" "$size")
  for key in cells macros core_area_um2 utilization_pct setup_ps_WC hold_ps_WC setup_ps_BC hold_ps_BC; do
    value=$(field "$report" $key)
    values+=("$value")
  done
  for corner in WC BC; do
    value=$(insertion "$report" $corner)
    values+=("$value")
  done
  command=$(field "$run" command)

  printf '| %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %.0f | %d | `%s` |\n' \
    "${values[@]}" "$drc" "$seconds" $((kilobytes / 1024)) "$command"

  # Sign-off criteria
  routed=$(field "$report" routed)
  [[ $routed == 1 ]] || miss "unrouted nets"
  [[ $drc =~ ^0+$ ]] || miss "$drc router DRC violations"

  # The report rounds to 0.1 ps, so -0.0 stands for a slack below zero.
  for corner in WC BC; do
    for check in setup hold; do
      slack=$(field "$report" "${check}_ps_$corner")
      if [[ ! $slack =~ ^[+-]?([0-9]+(\.[0-9]*)?|\.[0-9]+)$ ]]; then
        miss "$check slack at $corner is not a number ($slack)"
      elif [[ $slack == -* ]]; then
        miss "$check slack at $corner is $slack ps"
      fi
    done
  done
done

exit $status
