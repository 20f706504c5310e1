// =============================================================================
// tb_loopback.f : loopback testbench sources
// =============================================================================
dv/tb/tb_lane_if.sv
dv/loopback/tb_tx_if.sv
dv/tb/tb_lane_pkg.sv
dv/tb/tb_ber_pkg.sv
dv/loopback/tb_loopback_pkg.sv
dv/loopback/tb_loopback.sv
dv/tb/tb_chan_loops.c
dv/loopback/tb_loopback_dpi.c
