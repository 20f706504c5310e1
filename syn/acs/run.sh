#!/bin/sh
# =============================================================================
# run.sh : ACS step synthesis, placement and timing
# =============================================================================
# Usage: [ACS_STATES=8] syn/acs/run.sh [work directory], from the repository root
set -e

states=${ACS_STATES:-4}

here=$(cd "$(dirname "$0")" && pwd)
work=$(mkdir -p "${1:-build/syn_acs}" && cd "${1:-build/syn_acs}" && pwd)
export TMPDIR=/tmp

for top in dm_mlse_acs_one dm_mlse_acs_two; do
  nick=$top
  [ "$states" = 4 ] || nick=${top}_states$states
  make -C "$FLOW_HOME" DESIGN_CONFIG="$here/config.mk" ACS_TOP=$top ACS_STATES=$states \
    WORK_HOME="$work" place > "$work/$nick.flow.log" 2>&1
  results="$work/results/asap7/$nick/base"
  ACS_TOP=$top ACS_NETLIST="$results/1_2_yosys.v" ACS_SDC="$here/constraint.sdc" \
    sta -no_init -exit "$here/sta.tcl" > "$work/$nick.synth_timing.log" 2>&1
  ACS_ODB="$results/3_place.odb" ACS_SDC="$here/constraint.sdc" \
    openroad -no_init -exit "$here/sta_placed.tcl" > "$work/$nick.place_timing.log" 2>&1
  echo "$nick"
  echo "  synthesized, no wires: $(grep -m1 'data arrival time' "$work/$nick.synth_timing.log")"
  echo "  placed, estimated wires: $(awk '/=== path metric to path metric/ { on = 1 }
    on && /data arrival time/ { print; exit }' "$work/$nick.place_timing.log")"
done
