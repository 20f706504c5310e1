// =============================================================================
// dm_tx_code_if.sv : predistorted codes to the DAC output register
// =============================================================================

// Slot v is presented in cycle v + 13.
interface dm_tx_code_if #(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
);

  logic                               valid;
  logic [LANES-1:0][dm_tx_pkg::DAC_W-1:0] code;  // signed

  modport src(output valid, output code);
  modport snk(input valid, input code);

endinterface
