// =============================================================================
// tb_tx.f : transmit lane testbench sources
// =============================================================================
dv/tb_tx/tb_tx_if.sv
dv/tb_tx/tb_tx_pkg.sv
dv/tb_tx/tb_tx_tests_pkg.sv
dv/tb_tx/tb_tx_lane.sv
