# =============================================================================
# report.tcl : area and worst setup path per unit after synthesis
# =============================================================================

# ---- Load the netlist --------------------------------------------------------

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_2_yosys.sdc

# Resets are unbuffered before placement, so only data paths are timed.
foreach reset {rst_n presetn} {
  set port [get_ports -quiet $reset]
  if {[llength $port] > 0} {
    set_false_path -from $port
  }
}

# ---- Area per unit -----------------------------------------------------------

# A unit is an instance of the top module; loose top-level cells count as "top".
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set cells [dict create]
set area  [dict create]
foreach inst [$block getInsts] {
  set name [$inst getName]
  set slash [string first / $name]
  set unit [expr {$slash < 0 ? "top" : [string range $name 0 [expr {$slash - 1}]]}]
  set master [$inst getMaster]
  if {![dict exists $cells $unit]} {
    dict set cells $unit 0
    dict set area  $unit 0.0
  }
  dict incr cells $unit
  set um2 [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  dict set area $unit [expr {[dict get $area $unit] + $um2}]
}

# ---- Worst setup path per unit -----------------------------------------------

set endpoints [dict create]
foreach pin [all_registers -data_pins] {
  set inst [file dirname [get_full_name $pin]]
  set slash [string first / $inst]
  set unit [expr {$slash < 0 ? "top" : [string range $inst 0 [expr {$slash - 1}]]}]
  dict lappend endpoints $unit $pin
}

set report_file $::env(SYN_OUT)/timing_$::env(DESIGN_NICKNAME).rpt
file delete -force $report_file
puts "| unit | cells | area (um2) | worst slack (ps) | arrival (ps) | endpoint |"
puts "|---|---|---|---|---|---|"
set total_cells 0
set total_area  0.0
set worst_slack ""
foreach unit [lsort [dict keys $cells]] {
  set slack "-"
  set arrival "-"
  set endpoint "-"
  if {[dict exists $endpoints $unit]} {
    set paths [find_timing_paths -path_delay max -group_path_count 1 -corner WC \
                 -to [dict get $endpoints $unit]]
    if {[llength $paths] > 0} {
      set path [lindex $paths 0]
      set slack [format %.0f [get_property $path slack]]
      set arrival [format %.0f [get_property [lindex [get_property $path points] end] arrival]]
      set endpoint [get_full_name [get_property $path endpoint]]
      if {$worst_slack == "" || $slack < $worst_slack} {
        set worst_slack $slack
      }
      sta::redirect_file_append_begin $report_file
      report_checks -path_delay max -corner WC -format full -to [get_property $path endpoint]
      sta::redirect_file_end
    }
  }
  set unit_area [dict get $area $unit]
  puts [format "| %s | %d | %.1f | %s | %s | %s |" $unit [dict get $cells $unit] $unit_area $slack $arrival $endpoint]
  incr total_cells [dict get $cells $unit]
  set total_area [expr {$total_area + $unit_area}]
}
puts [format "| total | %d | %.1f | %s | | |" $total_cells $total_area $worst_slack]

# ---- Unit ports --------------------------------------------------------------

# A neighbour unit was timed with its inputs arriving 416 ps (20 %) after the
# clock. The worst arrival at an output port is printed apart from the table,
# so a combinational unit output can be held against that figure.
set data_inputs [list]
foreach port [all_inputs] {
  if {[lsearch -exact {clk rst_n presetn} [get_full_name $port]] < 0} {
    lappend data_inputs $port
  }
}
set port_checks [list \
  "register to output" [list -from [all_registers -clock_pins] -to [all_outputs]] arrival \
  "input to register"  [list -from $data_inputs -to [all_registers -data_pins]]  slack \
  "input to output"    [list -from $data_inputs -to [all_outputs]]               arrival]
foreach {label range figure} $port_checks {
  set paths [find_timing_paths -path_delay max -group_path_count 1 -corner WC {*}$range]
  if {[llength $paths] == 0} {
    puts "ports: $label: no path"
    continue
  }
  set path [lindex $paths 0]
  set value [get_property $path slack]
  if {$figure == "arrival"} {
    set value [get_property [lindex [get_property $path points] end] arrival]
  }
  puts [format "ports: %s: worst %s %.0f ps, %s to %s" $label $figure $value \
          [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
