// =============================================================================
// dm_mlse_traceback_stub.sv : empty traceback for the formal harnesses
// =============================================================================

module dm_mlse_traceback
  import dm_pkg::*;
#(
    parameter  int STATES  = MLSE_STATES,
    localparam int PM_W    = mlse_pm_width(STATES),
    localparam int STATE_W = $clog2(STATES)
) (
    input  logic                                            clk,
    input  logic [    STATES-1:0][   PM_W-1:0]              pm,
    input  logic [    STATES-1:0][STATE_W-1:0]              end_map,
    input  logic [MLSE_BLOCK-1:1][ STATES-1:0][STATE_W-1:0] path_map,
    input  logic [MLSE_BLOCK-1:0][ STATES-1:0]              path_low,
    output logic [MLSE_BLOCK-1:0][  SYM_W-1:0]              sym,
    output logic [MLSE_BLOCK-1:0]                           rel,
    output logic                                            merge
);

  assign sym   = '0;
  assign rel   = '0;
  assign merge = 1'b0;

endmodule
