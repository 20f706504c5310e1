// =============================================================================
// dm_ffe_if.sv : vector of FFE outputs
// =============================================================================

interface dm_ffe_if #(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
);

  logic                               valid;
  logic [LANES-1:0][dm_pkg::Y_W-1:0]  y;

  modport src(output valid, output y);
  modport snk(input valid, input y);

endinterface
