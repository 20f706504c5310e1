// =============================================================================
// dm_mlse_bm_stub.sv : empty branch metrics for the formal harnesses
// =============================================================================

module dm_mlse_bm
  import dm_pkg::*;
#(
    parameter  int STATES  = MLSE_STATES,
    localparam int ENTRIES = mlse_entries(STATES)
) (
    input  logic [     ENTRIES-1:0][      Y_W-1:0] table_y,
    input  logic [MLSE_SHIFT_W-1:0]                shift,
    input  logic [         Y_W-1:0]                y,
    output logic [     ENTRIES-1:0][MLSE_BM_W-1:0] bm
);

  assign bm = '0;

endmodule
