# =============================================================================
# acs_paths.tcl : ACS step arrival per launch and capture bank
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

# ---- Banks of the register wrapper -------------------------------------------

# The margin is a static setting, so only the path metric and survivor
# launches are on the recursion that the block length rests on.
set launches {
  "path metric" pm_in_q*
  "survivor"    last_in_q*
  "branch"      bm_q*
  "margin"      margin_q*
}
set captures {
  "path metric" pm_out*
  "decision"    decision*
  "low margin"  low_margin*
}

# ---- Worst arrival per pair ----------------------------------------------------

foreach {capture_label capture} $captures {
  set ends [get_pins -quiet $capture/D]
  foreach {launch_label launch} $launches {
    set starts [get_pins -quiet $launch/CLK]
    if {[llength $starts] == 0 || [llength $ends] == 0} {
      puts [format "acs: %-11s to %-11s : no register" $launch_label $capture_label]
      continue
    }
    set paths [find_timing_paths -path_delay max -corner WC -group_path_count 1 \
                 -from $starts -to $ends]
    if {[llength $paths] == 0} {
      puts [format "acs: %-11s to %-11s : no path" $launch_label $capture_label]
      continue
    }
    set path [lindex $paths 0]
    set arrival [get_property [lindex [get_property $path points] end] arrival]
    puts [format "acs: %-11s to %-11s : arrival %4.0f ps, slack %5.0f ps" \
            $launch_label $capture_label $arrival [get_property $path slack]]
  }
}
