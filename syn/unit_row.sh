#!/usr/bin/env bash
# =============================================================================
# unit_row.sh : one row of the unit-by-unit synthesis table
# =============================================================================
# Usage: unit_row.sh name timing.md how
#        unit_row.sh name - how count cells area slack
set -euo pipefail

name=$1
timing=$2
how=$3

# Figures of a timed run come from its total row
if [[ $timing == - ]]; then
  count=$4
  cells=$5
  area=$6
  slack=$7
else
  count=1
  IFS='|' read -r _ _ cells area slack _ < <(grep -E '^\| total \|' "$timing")
fi

slack=${slack// /}
awk -v name="$name" -v count="$count" -v cells="$cells" -v area="$area" \
    -v slack="${slack:--}" -v how="$how" \
  'BEGIN { printf "| %s | %d | %.1f | %s | %s |\n", name, count * cells, count * area, slack, how }'
