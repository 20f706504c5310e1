// =============================================================================
// dm_mlse_bm_wrap.sv : register wrapper timing one step's branch metrics
// =============================================================================

module dm_mlse_bm_wrap
  import dm_pkg::*;
#(
    parameter  int STATES   = MLSE_STATES,
    parameter  bit ABSOLUTE = 1'b0,
    localparam int ENTRIES  = mlse_entries(STATES)
) (
    input  logic                                   clk,
    input  logic [     ENTRIES-1:0][      Y_W-1:0] table_y,
    input  logic [MLSE_SHIFT_W-1:0]                shift,
    input  logic [         Y_W-1:0]                y,
    output logic [     ENTRIES-1:0][MLSE_BM_W-1:0] bm
);

  logic [     ENTRIES-1:0][      Y_W-1:0] table_q;
  logic [MLSE_SHIFT_W-1:0]                shift_q;
  logic [         Y_W-1:0]                y_q;
  logic [     ENTRIES-1:0][MLSE_BM_W-1:0] bm_d;

  // Launch registers
  always_ff @(posedge clk) begin
    table_q <= table_y;
    shift_q <= shift;
    y_q     <= y;
  end

  // Metric form
  // ABSOLUTE selects a copy of the unit without its squarer. It exists only
  // to compare area with the squared metric that the MLSE is built with.
  if (ABSOLUTE) begin : g_absolute
    dm_mlse_bm_abs #(
        .STATES(STATES)
    ) u_bm (
        .table_y(table_q),
        .shift  (shift_q),
        .y      (y_q),
        .bm     (bm_d)
    );
  end else begin : g_squared
    dm_mlse_bm #(
        .STATES(STATES)
    ) u_bm (
        .table_y(table_q),
        .shift  (shift_q),
        .y      (y_q),
        .bm     (bm_d)
    );
  end

  // Capture registers
  always_ff @(posedge clk) begin
    bm <= bm_d;
  end

endmodule
