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
  localparam int GROUP  = 32;
  localparam int GROUPS = (LANES + GROUP - 1) / GROUP;

  // Symbols of slot v arrive in v + 5 and y leaves in v + 10
  localparam int STAGES = TX_PD_COMMIT_LAG - TX_FFE_COMMIT_LAG + 1;

  logic [ STAGES-1:0]                  valid_q;
  logic [   SPAN-1:0]                  nonzero;
  logic [   SPAN-1:0]                  negative;
  logic [   SPAN-1:0]                  triple;
  logic [TX_TAPS-1:0][3:0][MULT_W-1:0] multiple;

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

    assign multiple[k][0] = single;
    assign multiple[k][1] = three;
    assign multiple[k][2] = -single;
    assign multiple[k][3] = -three;
  end

  // ---------------------------------------------------------------------------
  // Position groups
  // ---------------------------------------------------------------------------
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int FIRST   = g * GROUP;
    localparam int COUNT   = LANES - FIRST < GROUP ? LANES - FIRST : GROUP;
    localparam int ENTRIES = COUNT + TX_TAPS - 1;

    dm_tx_ffe_group #(
        .POSITIONS(COUNT),
        .MULT_W   (MULT_W),
        .ENTRIES  (ENTRIES)
    ) u_group (
        .clk     (clk),
        .nonzero (nonzero[FIRST+:ENTRIES]),
        .negative(negative[FIRST+:ENTRIES]),
        .triple  (triple[FIRST+:ENTRIES]),
        .multiple(multiple),
        .y       (y.y[FIRST+:COUNT])
    );
  end

endmodule
