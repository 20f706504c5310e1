// =============================================================================
// dm_decision_if.sv : FFE output with symbol decisions and reliability
// =============================================================================

interface dm_decision_if #(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
);

  logic                                 valid;
  logic                                 mlse;  // vector decided by the MLSE
  logic [LANES-1:0][dm_pkg::Y_W-1:0]    y;
  logic [LANES-1:0][dm_pkg::SYM_W-1:0]  sym;
  logic [LANES-1:0]                     rel;

  modport src(output valid, output mlse, output y, output sym, output rel);
  modport snk(input valid, input mlse, input y, input sym, input rel);

endinterface
