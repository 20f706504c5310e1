// =============================================================================
// dm_beat_if.sv : decoded beat from the decoder to the output stream
// =============================================================================

interface dm_beat_if #(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
);

  logic                  valid;
  logic                  mlse;
  logic [2*LANES-1:0]    data;  // symbol p: bit 2p is the LSB, 2p+1 the MSB
  logic [LANES-1:0]      rel;

  modport src(output valid, output mlse, output data, output rel);
  modport snk(input valid, input mlse, input data, input rel);

endinterface
