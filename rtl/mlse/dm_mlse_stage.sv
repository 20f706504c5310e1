// =============================================================================
// dm_mlse_stage.sv : branch metrics and two chained ACS steps
// =============================================================================

module dm_mlse_stage
  import dm_pkg::*;
#(
    parameter  bit FRONT = 1'b0,
    localparam int STEPS = 2
) (
    input  logic                                                    clk,
    input  logic                                                    load,
    input  logic [        STEPS-1:0][        Y_W-1:0]               y,
    input  logic [LEVEL_ENTRIES-1:0][        Y_W-1:0]               table_y,
    input  logic [ MLSE_SHIFT_W-1:0]                                shift,
    input  logic [MLSE_MARGIN_W-1:0]                                margin,
    input  logic [  MLSE_STATES-1:0][  MLSE_PM_W-1:0]               pm_in,
    output logic [  MLSE_STATES-1:0][  MLSE_PM_W-1:0]               pm,
    output logic [        STEPS-1:0][MLSE_STATES-1:0][   SYM_W-1:0] decision,
    output logic [        STEPS-1:0][MLSE_STATES-1:0]               low_margin
);

  typedef logic [MLSE_STATES-1:0][MLSE_STATES-1:0][MLSE_BM_W-1:0] bm_set_t;
  typedef logic [MLSE_STATES-1:0][MLSE_PM_W-1:0] pm_set_t;

  bm_set_t bm_d[STEPS];
  bm_set_t bm_q[STEPS];
  pm_set_t pm_mid;
  pm_set_t pm_out;

  // ---------------------------------------------------------------------------
  // Branch metrics
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < STEPS; s++) begin : g_bm
    dm_mlse_bm u_bm (
        .table_y(table_y),
        .shift  (shift),
        .y      (y[s]),
        .bm     (bm_d[s])
    );
  end

  // Only the front stage holds its metrics while load is low. The stages
  // behind it settle on their own once the input holds.
  if (FRONT) begin : g_front
    always_ff @(posedge clk) begin
      if (load) begin
        bm_q <= bm_d;
      end
    end
  end else begin : g_behind
    logic unused_load;
    assign unused_load = load;

    always_ff @(posedge clk) begin
      bm_q <= bm_d;
    end
  end

  // ---------------------------------------------------------------------------
  // ACS steps
  // ---------------------------------------------------------------------------
  dm_mlse_acs u_acs_even (
      .pm_in     (pm_in),
      .bm        (bm_q[0]),
      .margin    (margin),
      .pm_out    (pm_mid),
      .decision  (decision[0]),
      .low_margin(low_margin[0])
  );

  dm_mlse_acs u_acs_odd (
      .pm_in     (pm_mid),
      .bm        (bm_q[1]),
      .margin    (margin),
      .pm_out    (pm_out),
      .decision  (decision[1]),
      .low_margin(low_margin[1])
  );

  // No reset and no enable, to keep the two steps alone on the critical path
  always_ff @(posedge clk) begin
    pm <= pm_out;
  end

endmodule
