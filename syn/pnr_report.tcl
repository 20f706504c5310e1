# =============================================================================
# pnr_report.tcl : routed unit figures at both corners
# =============================================================================

# ---- Load the routed design --------------------------------------------------

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/6_pnr.rpt w]

# ---- Cells and area ----------------------------------------------------------

# Fill, tap and end cap cells are left out of the count and the utilization.
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type   [$master getType]
  if {[string match CORE_SPACER* $type] || [string match ENDCAP* $type]
      || [string match CORE_WELLTAP* $type] || [$master isFiller]} {
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

puts $report [format "cells            %d" $cells]
puts $report [format "macros           %d" $macros]
puts $report [format "core_area_um2    %.1f" $core_area]
puts $report [format "utilization_pct  %.1f" [expr {100.0 * $cell_area / $core_area}]]

# ---- Routing -----------------------------------------------------------------

puts $report [format "routed           %d" [design_is_routed]]

# ---- Slack per corner --------------------------------------------------------

foreach corner $::env(CORNERS) {
  set setup [worst_slack -corner $corner -max]
  set hold  [worst_slack -corner $corner -min]
  puts $report [format "setup_ps_%s      %.1f" $corner $setup]
  puts $report [format "hold_ps_%s       %.1f" $corner $hold]
}
# ---- Clock insertion per corner ----------------------------------------------

# Earliest and latest clock arrival at a register, rising edge. The port
# delays assume the value in constraint.sdc, and this shows how close the
# unit's own tree came to it.
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -clocks [get_clocks clk] -scenes $corner
  set text [sta::redirect_string_end]
  if {![regexp -line {^[ \t]*(-?[0-9.]+)[ \t]+(-?[0-9.]+)[ \t]+latency[ \t]*$} $text -> early late]} {
    error "no clock latency for corner $corner"
  }
  puts $report [format "insertion_ps_%s %.1f %.1f" $corner $early $late]
}
close $report

# ---- Worst paths -------------------------------------------------------------

set paths $::env(REPORTS_DIR)/6_pnr_paths.rpt
file delete -force $paths
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    sta::redirect_file_append_begin $paths
    puts "=== corner $corner, path delay $delay"
    report_checks -corner $corner -path_delay $delay -format full_clock_expanded \
      -fields {slew cap fanout}
    sta::redirect_file_end
  }
}
