// =============================================================================
// dm_tx_y_if.sv : FFE output to the predistortion
// =============================================================================

// Slot v is presented in cycle v + 10.
interface dm_tx_y_if #(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
);

  logic                                valid;
  logic [LANES-1:0][dm_tx_pkg::TX_Y_W-1:0] y;  // signed, quarter DAC codes

  modport src(output valid, output y);
  modport snk(input valid, input y);

endinterface
