#!/bin/sh
# =============================================================================
# run.sh : ACS step synthesis, placement and timing
# =============================================================================
# Usage: syn/acs/run.sh [work directory], from the repository root
set -e

here=$(cd "$(dirname "$0")" && pwd)
work=$(mkdir -p "${1:-build/syn_acs}" && cd "${1:-build/syn_acs}" && pwd)
export TMPDIR=/tmp

for top in dm_mlse_acs_one dm_mlse_acs_two; do
  make -C "$FLOW_HOME" DESIGN_CONFIG="$here/config.mk" ACS_TOP=$top \
    WORK_HOME="$work" place > "$work/$top.flow.log" 2>&1
  results="$work/results/asap7/$top/base"
  ACS_TOP=$top ACS_NETLIST="$results/1_2_yosys.v" ACS_SDC="$here/constraint.sdc" \
    sta -no_init -exit "$here/sta.tcl" > "$work/$top.synth_timing.log" 2>&1
  ACS_ODB="$results/3_place.odb" ACS_SDC="$here/constraint.sdc" \
    openroad -no_init -exit "$here/sta_placed.tcl" > "$work/$top.place_timing.log" 2>&1
  echo "$top"
  echo "  synthesized, no wires: $(grep -m1 'data arrival time' "$work/$top.synth_timing.log")"
  echo "  placed, estimated wires: $(awk '/=== path metric to path metric/ { on = 1 }
    on && /data arrival time/ { print; exit }' "$work/$top.place_timing.log")"
done
