// =============================================================================
// dm_mlse_acs_stub.sv : empty ACS step for the formal harnesses
// =============================================================================

module dm_mlse_acs
  import dm_pkg::*;
#(
    parameter  int STATES       = MLSE_STATES,
    parameter  int LOW_MARGIN_W = MLSE_BM_W,
    localparam int PM_W         = mlse_pm_width(STATES),
    localparam int ENTRIES      = mlse_entries(STATES)
) (
    input  logic [      STATES-1:0][     PM_W-1:0] pm_in,
    input  logic [      STATES-1:0]                last_in,
    input  logic [     ENTRIES-1:0][MLSE_BM_W-1:0] bm,
    input  logic [LOW_MARGIN_W-1:0]                margin,
    output logic [      STATES-1:0][     PM_W-1:0] pm_out,
    output logic [      STATES-1:0][    SYM_W-1:0] decision,
    output logic [      STATES-1:0]                low_margin
);

  assign pm_out     = '0;
  assign decision   = '0;
  assign low_margin = '0;

endmodule
