// =============================================================================
// dm_mlse_bm.sv : branch metrics of one symbol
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

  localparam int DIFF_W = Y_W + 1;
  localparam int SQUARE_W = 2 * MLSE_DIFF_W;

  typedef logic signed [DIFF_W-1:0] diff_t;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    diff_t                   above;
    diff_t                   below;
    diff_t                   distance;
    logic  [MLSE_DIFF_W-1:0] clipped;
    logic  [   SQUARE_W-1:0] square;
    logic  [   SQUARE_W-1:0] scaled;

    // Both differences at once, so the sign only steers a mux
    assign above = diff_t'(signed'(y)) - diff_t'(signed'(table_y[i]));
    assign below = diff_t'(signed'(table_y[i])) - diff_t'(signed'(y));
    assign distance = above[DIFF_W-1] ? below : above;

    assign clipped = |distance[DIFF_W-1:MLSE_DIFF_W] ? '1 : distance[MLSE_DIFF_W-1:0];
    assign square = clipped * clipped;
    assign scaled = square >> shift;

    assign bm[i] = |scaled[SQUARE_W-1:MLSE_BM_W] ? MLSE_BM_W'(MLSE_BM_MAX) : scaled[MLSE_BM_W-1:0];
  end

endmodule
