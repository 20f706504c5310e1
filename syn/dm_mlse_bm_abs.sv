// =============================================================================
// dm_mlse_bm_abs.sv : absolute-error branch metrics, area comparison only
// =============================================================================

// This is dm_mlse_bm with the squarer taken out, so the metric is the clipped
// distance itself. No RTL instantiates it. The MLSE keeps the squared metric.
module dm_mlse_bm_abs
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

  typedef logic signed [DIFF_W-1:0] diff_t;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    diff_t                   above;
    diff_t                   below;
    diff_t                   distance;
    logic  [MLSE_DIFF_W-1:0] clipped;
    logic  [MLSE_DIFF_W-1:0] scaled;

    // Distance and clip as in the squared form
    assign above = diff_t'(signed'(y)) - diff_t'(signed'(table_y[i]));
    assign below = diff_t'(signed'(table_y[i])) - diff_t'(signed'(y));
    assign distance = above[DIFF_W-1] ? below : above;

    assign clipped = |distance[DIFF_W-1:MLSE_DIFF_W] ? '1 : distance[MLSE_DIFF_W-1:0];

    // The clipped distance stays below the metric limit, so the shift is
    // kept and the saturation falls away.
    assign scaled = clipped >> shift;
    assign bm[i] = MLSE_BM_W'(scaled);
  end

endmodule
