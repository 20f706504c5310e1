# =============================================================================
# constraint.sdc : lane clock for the ACS step timing
# =============================================================================
# 480 MHz, ASAP7 units are picoseconds
set clk_period 2080

create_clock -name clk -period $clk_period [get_ports clk]

# Every path of interest is register to register
set_input_delay 0 -clock clk [all_inputs -no_clocks]
set_output_delay 0 -clock clk [all_outputs]
