// =============================================================================
// dm_ffe.sv : 32-tap feed-forward equalizer with coefficient banks
// =============================================================================

module dm_ffe
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input logic               clk,
    input logic               rst_n,
    input logic               presetn,
          dm_sample_if.snk    samples,
          dm_ffe_if.src       ffe_out,
          dm_coef_host_if.ffe host,
          dm_coef_if.ffe      loops
);

  localparam int DIGITS = SAMPLE_W / 2;
  localparam int MULT_W = COEF_W + 2;
  localparam int SPAN = LANES + TAPS - 1;

  // The active bank changes in the cycle after a commit request and serves
  // vector t + APPLY_DELAY, which reaches the window one cycle after the
  // ingress output.
  localparam int SET_DELAY = INGRESS_LATENCY + APPLY_DELAY;
  localparam int STAGES = FFE_LATENCY;

  coef_set_t                                         active_set;
  coef_set_t [SET_DELAY-1:0]                         set_q;
  coef_set_t                                         window_set;
  logic      [   STAGES-1:0]                         valid_q;
  logic      [     SPAN-1:0][DIGITS-1:0]             nonzero;
  logic      [     SPAN-1:0][DIGITS-1:0][       1:0] select;
  logic      [     TAPS-1:0][       3:0][MULT_W-1:0] multiple;

  // ---------------------------------------------------------------------------
  // Coefficient banks
  // ---------------------------------------------------------------------------
  dm_ffe_coef u_coef (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .host      (host),
      .loops     (loops),
      .active_set(active_set)
  );

  // ---------------------------------------------------------------------------
  // Set travelling with the data
  // ---------------------------------------------------------------------------
  // The copies are reset with the banks so they never disagree with them.
  always_ff @(posedge clk) begin
    if (!presetn) begin
      for (int s = 0; s < SET_DELAY; s++) begin
        set_q[s]         <= '0;
        set_q[s].coef[0] <= COEF_W'(1 << COEF_FRAC);
      end
    end else begin
      set_q <= {set_q[SET_DELAY-2:0], active_set};
    end
  end

  assign window_set = set_q[SET_DELAY-1];

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], samples.valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Window, digits and multiples
  // ---------------------------------------------------------------------------
  dm_ffe_window #(
      .LANES (LANES),
      .DIGITS(DIGITS),
      .SPAN  (SPAN)
  ) u_window (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (samples.valid),
      .sample (samples.sample),
      .cursor (window_set.cursor),
      .nonzero(nonzero),
      .select (select)
  );

  dm_ffe_multiples #(
      .MULT_W(MULT_W)
  ) u_multiples (
      .clk     (clk),
      .coef    (window_set.coef),
      .multiple(multiple)
  );

  // ---------------------------------------------------------------------------
  // Positions
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < LANES; p++) begin : g_position
    dm_ffe_slice #(
        .DIGITS(DIGITS),
        .MULT_W(MULT_W)
    ) u_slice (
        .clk     (clk),
        .rst_n   (rst_n),
        .valid   (valid_q[STAGES-2]),
        .nonzero (nonzero[p+:TAPS]),
        .select  (select[p+:TAPS]),
        .multiple(multiple),
        .y       (ffe_out.y[p])
    );
  end

  assign ffe_out.valid = valid_q[STAGES-1];

endmodule
