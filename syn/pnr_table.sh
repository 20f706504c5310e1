#!/usr/bin/env bash
# =============================================================================
# pnr_table.sh : table of routed units from the flow reports
# =============================================================================
# Usage: pnr_table.sh build/pnr/<unit> ...
set -euo pipefail

fail() {
  echo "pnr_table: $*" >&2
  exit 1
}

# Field of a "name value" file, never empty
field() {
  local value
  value=$(awk -v key="$2" '$1 == key { $1 = ""; sub(/^ +/, ""); print; exit }' "$1")
  [[ -n $value ]] || fail "no $2 in $1"
  echo "$value"
}

echo "| unit | size | cells | macros | core area (um2) | utilization (%) | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) | DRC | time (s) | memory (MB) | command |"
echo "|---|---|---|---|---|---|---|---|---|---|---|---|---|---|"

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

  # Every net routed
  [[ $(field "$report" routed) == 1 ]] || fail "unrouted nets in $work"

  # Router violations after the last iteration
  drc=$(grep -oE '"detailedroute__route__drc_errors": *[0-9]+' "$route" | tail -n 1 | grep -oE '[0-9]+$') \
    || fail "no DRC count in $route"

  read -r seconds kilobytes < <(tail -n 1 "$usage")
  [[ $kilobytes =~ ^[0-9]+$ ]] || fail "no run time and memory in $usage"

  printf '| %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %s | %.0f | %d | `%s` |\n' \
    "$(field "$run" unit)" "$(field "$run" size)" \
    "$(field "$report" cells)" "$(field "$report" macros)" \
    "$(field "$report" core_area_um2)" "$(field "$report" utilization_pct)" \
    "$(field "$report" setup_ps_WC)" "$(field "$report" hold_ps_WC)" \
    "$(field "$report" setup_ps_BC)" "$(field "$report" hold_ps_BC)" \
    "$drc" "$seconds" $((kilobytes / 1024)) "$(field "$run" command)"
done
