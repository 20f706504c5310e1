// =============================================================================
// dm_tx_sym_if.sv : symbols sent, from the encoder to the FFE
// =============================================================================

// Slot v is presented in cycle v + 5.
interface dm_tx_sym_if #(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
);

  logic                              valid;
  logic [LANES-1:0][dm_tx_pkg::SYM_W-1:0] sym;  // level index after precoding

  modport src(output valid, output sym);
  modport snk(input valid, input sym);

endinterface
