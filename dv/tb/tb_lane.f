// =============================================================================
// tb_lane.f : lane testbench sources
// =============================================================================
dv/tb/tb_lane_if.sv
dv/tb/tb_lane_pkg.sv
dv/tb/tb_ber_pkg.sv
dv/tb/tb_loops_pkg.sv
dv/tb/tb_slip_pkg.sv
dv/tb/tb_presets_pkg.sv
dv/tb/tb_cal_pkg.sv
dv/tb/tb_mon_pkg.sv
dv/tb/tb_tests_pkg.sv
dv/tb/tb_lane.sv
dv/tb/tb_chan_loops.c
dv/tb/tb_mon_dpi.c
dv/tb/tb_presets_dpi.c
dv/tb/tb_mlse8_dpi.c
