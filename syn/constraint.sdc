# =============================================================================
# constraint.sdc : lane clock and port delays, 480 MHz
# =============================================================================

# ---- Clock -------------------------------------------------------------------

# 2080 ps is 3 ps under the 480 MHz period, so every figure taken with it
# holds at 480 MHz.
set clock_period 2080
set clock_port   [get_ports clk]

# The layout flow reads this file a second time after CTS, when the clock
# exists and is propagated (syn/cts_ports.tcl).
if {[llength [get_clocks -quiet clk]] == 0} {
  create_clock -name clk -period $clock_period $clock_port
}

# ---- Port reference ----------------------------------------------------------

# In the lane the unit on the other side of a port runs from the same clock
# tree, balanced to the insertion delay of this unit at every corner. Port
# delays taken from the clock port would put the neighbour one insertion
# delay early and ask for hold buffers on every input. After CTS the delays
# therefore refer to the clock arrival at the register with the median
# insertion of this unit (::port_reference, a pin), which STA takes at each
# corner. Before CTS the clock is ideal and they refer to its edge.
if {[info exists ::port_reference]} {
  set reference [list -reference_pin $::port_reference]
} else {
  set reference {}
}

# ---- Port delays -------------------------------------------------------------

# A unit port faces a neighbouring unit of the same lane on the same clock.
# Both sides of a port share the cycle, and each side gets 20 % of it
# (416 ps) for its clock-to-output or setup and the wire across the lane.
# A port that passes straight through a unit still has 60 % of the cycle.
set input_delay_max  [expr {0.20 * $clock_period}]
set output_delay_max [expr {0.20 * $clock_period}]

# The earliest input is taken at the clock arrival itself (0 ps), because the
# neighbour may launch from a flop straight onto the port. Its clock-to-output
# (at least 45 ps at the fast corner) is not counted, and it covers the clock
# skew between the two units on this side of the port.
set input_delay_min  0

# An output must hold for 75 ps after the clock arrives. This covers the hold
# time of a neighbouring flop that captures the port with no logic in front of
# it (at most 22 ps in the slow-corner library, taken as 25 ps) and 50 ps of
# clock skew between the two units, about the skew within one unit tree.
set output_delay_min -75

set input_ports  [delete_from_list [all_inputs] $clock_port]
set output_ports [all_outputs]

set_input_delay  -clock clk {*}$reference -max $input_delay_max  $input_ports
set_input_delay  -clock clk {*}$reference -min $input_delay_min  $input_ports
set_output_delay -clock clk {*}$reference -max $output_delay_max $output_ports
set_output_delay -clock clk {*}$reference -min $output_delay_min $output_ports

# ---- Port electrical ---------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load         3.9 $output_ports
