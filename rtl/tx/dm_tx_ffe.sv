// =============================================================================
// dm_tx_ffe.sv : 8-tap symbol FFE of the transmit lane
// =============================================================================

module dm_tx_ffe
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input logic           clk,
    input logic           rst_n,
          dm_tx_csr_if.ffe csr,
          dm_tx_sym_if.snk sym,
          dm_tx_y_if.src   y
);

  localparam int MULT_W = TX_COEF_W + TX_LEVEL_W - 1;
  localparam int SPAN   = LANES + TX_TAPS - 1;

  // Symbols of slot v arrive in v + 5 and y leaves in v + 10
  localparam int STAGES = TX_PD_COMMIT_LAG - TX_FFE_COMMIT_LAG + 1;

  logic [ STAGES-1:0]                        valid_q;
  logic [   SPAN-1:0]                        nonzero;
  logic [   SPAN-1:0]                        negative;
  logic [   SPAN-1:0]                        triple;
  logic [TX_TAPS-1:0][3:0][MULT_W-1:0]       multiple_next;
  logic [TX_TAPS-1:0][3:0][MULT_W-1:0]       multiple_q;

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || !csr.run) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], sym.valid};
    end
  end

  assign y.valid = valid_q[STAGES-1];

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // The window of slot v is complete in v + 6, the cycle in which the active
  // set belongs to it, so the cursor shift uses the set directly.
  dm_tx_ffe_window #(
      .LANES(LANES),
      .SPAN (SPAN)
  ) u_window (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid   (sym.valid),
      .sym     (sym.sym),
      .cursor  (csr.ffe_set.cursor),
      .nonzero (nonzero),
      .negative(negative),
      .triple  (triple)
  );

  // ---------------------------------------------------------------------------
  // Tap multiples
  // ---------------------------------------------------------------------------
  // Entry index is {negative, triple}: +c, +3c, -c, -3c.
  for (genvar k = 0; k < TX_TAPS; k++) begin : g_multiple
    logic signed [MULT_W-1:0] single;
    logic signed [MULT_W-1:0] three;

    assign single = MULT_W'(signed'(csr.ffe_set.coef[k]));
    assign three  = single + (single <<< 1);

    assign multiple_next[k][0] = single;
    assign multiple_next[k][1] = three;
    assign multiple_next[k][2] = -single;
    assign multiple_next[k][3] = -three;
  end

  always_ff @(posedge clk) begin
    multiple_q <= multiple_next;
  end

  // ---------------------------------------------------------------------------
  // Positions
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < LANES; p++) begin : g_position
    dm_tx_ffe_position #(
        .MULT_W(MULT_W)
    ) u_position (
        .clk     (clk),
        .nonzero (nonzero[p+:TX_TAPS]),
        .negative(negative[p+:TX_TAPS]),
        .triple  (triple[p+:TX_TAPS]),
        .multiple(multiple_q),
        .y       (y.y[p])
    );
  end

endmodule
