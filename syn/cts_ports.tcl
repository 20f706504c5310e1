# =============================================================================
# cts_ports.tcl : port delays on the built clock tree
# =============================================================================

# Runs as the post-CTS hook of the stock flow, whose own CTS timing repair is
# switched off in config.mk. The port delays must be in place before hold
# repair, so the repair follows here.

set constraints [file join [file dirname [file normalize [info script]]] constraint.sdc]

# ---- Reference register ------------------------------------------------------

set_propagated_clock [get_clocks clk]
estimate_parasitics -placement

set arrivals {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend arrivals [list [get_property $pin arrival_max_rise] $pin]
}
if {[llength $arrivals] == 0} {
  error "cts_ports: no register clock pin"
}
set arrivals [lsort -real -index 0 $arrivals]
set median   [lindex $arrivals [expr {[llength $arrivals] / 2}]]
set ::port_reference [lindex $median 1]
puts [format "cts_ports: reference %s, %.1f ps at the slow corner, %d registers" \
  [get_full_name $::port_reference] [lindex $median 0] [llength $arrivals]]

# ---- Port delays -------------------------------------------------------------

set clock_port [get_ports clk]
unset_input_delay  -clock [get_clocks clk] [delete_from_list [all_inputs] $clock_port]
unset_output_delay -clock [get_clocks clk] [all_outputs]
source $constraints
set_propagated_clock [get_clocks clk]

# ---- Timing repair as in the stock CTS step ----------------------------------

# The buffer limit is raised from the default 20 % of the instances to 40 %.
# Every output driven straight from a flop needs about one hold buffer, and
# the FFE shared logic has 1,600 such outputs at width 32. A unit that is
# little more than output flops, such as the DAC output register, needs two
# per output and sets a higher limit in HOLD_BUFFER_PERCENT.
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
  set buffer_percent $::env(HOLD_BUFFER_PERCENT)
} else {
  set buffer_percent 40
}
estimate_parasitics -placement
repair_timing_helper -max_buffer_percent $buffer_percent

set result [catch { detailed_placement } msg]
if {$result != 0} {
  error "cts_ports: detailed placement failed after repair: $msg"
}
check_placement -verbose
