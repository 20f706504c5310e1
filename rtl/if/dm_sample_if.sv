// =============================================================================
// dm_sample_if.sv : vector of ADC samples between lane units
// =============================================================================

interface dm_sample_if #(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
);

  logic                                    valid;
  logic [LANES-1:0][dm_pkg::SAMPLE_W-1:0]  sample;  // index 0 is the oldest

  modport src(output valid, output sample);
  modport snk(input valid, input sample);

endinterface
