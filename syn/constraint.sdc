# =============================================================================
# constraint.sdc : lane clock and port delays, 480 MHz
# =============================================================================

# ---- Clock -------------------------------------------------------------------

set clock_period 2080
set clock_port   [get_ports clk]

create_clock -name clk -period $clock_period $clock_port

# ---- Ports -------------------------------------------------------------------

set input_ports  [delete_from_list [all_inputs] $clock_port]
set output_ports [all_outputs]

set_input_delay  -clock clk -max [expr {0.20 * $clock_period}] $input_ports
set_input_delay  -clock clk -min [expr {0.05 * $clock_period}] $input_ports
set_output_delay -clock clk -max [expr {0.20 * $clock_period}] $output_ports
set_output_delay -clock clk -min [expr {0.05 * $clock_period}] $output_ports

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $input_ports
set_load         3.9 $output_ports
