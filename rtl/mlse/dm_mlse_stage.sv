// =============================================================================
// dm_mlse_stage.sv : branch metrics and two chained ACS steps
// =============================================================================

module dm_mlse_stage
  import dm_pkg::*;
#(
    parameter  int STATES  = MLSE_STATES,
    parameter  bit FRONT   = 1'b0,
    localparam int STEPS   = 2,
    localparam int PM_W    = mlse_pm_width(STATES),
    localparam int ENTRIES = mlse_entries(STATES)
) (
    input  logic                                            clk,
    input  logic                                            load,
    input  logic [        STEPS-1:0][   Y_W-1:0]            y,
    input  logic [      ENTRIES-1:0][   Y_W-1:0]            table_y,
    input  logic [ MLSE_SHIFT_W-1:0]                        shift,
    input  logic [MLSE_MARGIN_W-1:0]                        margin,
    input  logic [       STATES-1:0][  PM_W-1:0]            pm_in,
    input  logic [       STATES-1:0]                        last_in,
    output logic [       STATES-1:0][  PM_W-1:0]            pm,
    output logic [       STATES-1:0]                        last,
    output logic [        STEPS-1:0][STATES-1:0][SYM_W-1:0] decision,
    output logic [        STEPS-1:0][STATES-1:0]            low_margin
);

  typedef logic [ENTRIES-1:0][MLSE_BM_W-1:0] bm_set_t;
  typedef logic [STATES-1:0][PM_W-1:0] pm_set_t;
  typedef logic [STATES-1:0] flag_set_t;
  typedef logic [STATES-1:0][SYM_W-1:0] decision_set_t;

  bm_set_t       bm_d          [STEPS];
  bm_set_t       bm_q          [STEPS];
  pm_set_t       pm_mid;
  pm_set_t       pm_out;
  flag_set_t     last_mid;
  flag_set_t     last_out;

  // One signal per step, so simulation sees no loop through the array
  decision_set_t decision_even;
  decision_set_t decision_odd;

  // ---------------------------------------------------------------------------
  // Branch metrics
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < STEPS; s++) begin : g_bm
    dm_mlse_bm #(
        .STATES(STATES)
    ) u_bm (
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
  dm_mlse_acs #(
      .STATES(STATES)
  ) u_acs_even (
      .pm_in     (pm_in),
      .last_in   (last_in),
      .bm        (bm_q[0]),
      .margin    (margin),
      .pm_out    (pm_mid),
      .decision  (decision_even),
      .low_margin(low_margin[0])
  );

  dm_mlse_acs #(
      .STATES(STATES)
  ) u_acs_odd (
      .pm_in     (pm_mid),
      .last_in   (last_mid),
      .bm        (bm_q[1]),
      .margin    (margin),
      .pm_out    (pm_out),
      .decision  (decision_odd),
      .low_margin(low_margin[1])
  );

  assign decision = {decision_odd, decision_even};

  // Survivor bits, the upper decision bit of every state
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      last_mid[s] = decision_even[s][1];
      last_out[s] = decision_odd[s][1];
    end
  end

  // No reset and no enable, to keep the two steps alone on the critical path
  always_ff @(posedge clk) begin
    pm <= pm_out;
  end

  if (STATES == MLSE_WIDE_STATES) begin : g_survivor
    always_ff @(posedge clk) begin
      last <= last_out;
    end
  end else begin : g_no_survivor
    logic unused_last;
    assign unused_last = ^last_out;
    assign last = '0;
  end

endmodule
