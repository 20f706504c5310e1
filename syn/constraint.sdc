# =============================================================================
# constraint.sdc : lane clock and port delays, 480 MHz
# =============================================================================

# ---- Clock -------------------------------------------------------------------

# 2080 ps is 3 ps under the 480 MHz period, so every figure taken with it
# holds at 480 MHz.
set clock_period 2080
set clock_port   [get_ports clk]

create_clock -name clk -period $clock_period $clock_port

# ---- Ports -------------------------------------------------------------------

# A unit port faces a neighbouring unit of the same lane on the same clock.
# Both sides of a port share the cycle, and each side gets 20 % of it
# (416 ps) for its clock-to-output or setup and the wire across the lane.
# A port that passes straight through a unit still has 60 % of the cycle.
set input_delay_max  [expr {0.20 * $clock_period}]
set output_delay_max [expr {0.20 * $clock_period}]

# The earliest input is taken at the clock edge itself (0 ps), because the
# neighbour may launch from a flop straight onto the port. The hold margin of
# a flop behind a port then does not lean on the neighbour's clock-to-output.
set input_delay_min  0

# An output must not change within 104 ps (5 % of the cycle) after the edge.
# This covers the hold time of a neighbouring flop that captures the port
# with no logic in front of it and the clock skew between the two units.
set output_delay_min [expr {-0.05 * $clock_period}]

set input_ports  [delete_from_list [all_inputs] $clock_port]
set output_ports [all_outputs]

set_input_delay  -clock clk -max $input_delay_max  $input_ports
set_input_delay  -clock clk -min $input_delay_min  $input_ports
set_output_delay -clock clk -max $output_delay_max $output_ports
set_output_delay -clock clk -min $output_delay_min $output_ports

# ---- Port electrical ---------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load         3.9 $output_ports
