// =============================================================================
// dm_tx_slot_if.sv : input slot from the stream input to the encoder
// =============================================================================

// Slot v is presented in cycle v + 1.
interface dm_tx_slot_if #(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
);

  logic                  valid;    // carries a vector: beat, fill, PRBS or pattern
  logic                  fill;     // underflow, bits come from the pattern
  dm_tx_pkg::tx_source_e    source;
  logic                  precode;
  logic [2*LANES-1:0]    data;     // accepted beat, tdata order

  modport src(output valid, output fill, output source, output precode, output data);
  modport snk(input valid, input fill, input source, input precode, input data);

endinterface
