// =============================================================================
// dm_tx_ffe_position.sv : tap sum and rounding of one position
// =============================================================================

module dm_tx_ffe_position
  import dm_tx_pkg::*;
#(
    parameter int MULT_W = TX_COEF_W + TX_LEVEL_W - 1
) (
    input  logic                                  clk,
    input  logic [TX_TAPS-1:0]                    nonzero,
    input  logic [TX_TAPS-1:0]                    negative,
    input  logic [TX_TAPS-1:0]                    triple,
    input  logic [TX_TAPS-1:0][3:0][MULT_W-1:0]   multiple,
    output logic [ TX_Y_W-1:0]                    y
);

  localparam int PAIRS    = TX_TAPS / 2;
  localparam int PAIR_W   = MULT_W + 1;
  localparam int SCALED_W = TX_SUM_W - TX_FFE_SHIFT;
  localparam int EXCESS_W = SCALED_W - TX_Y_W + 1;
  localparam logic [TX_SUM_W-1:0] HALF = TX_SUM_W'(1 << (TX_FFE_SHIFT - 1));

  logic [TX_TAPS-1:0][MULT_W-1:0]   product;
  logic [  PAIRS-1:0][PAIR_W-1:0]   pair_next;
  logic [  PAIRS-1:0][PAIR_W-1:0]   pair_q;
  logic [TX_SUM_W-1:0]              sum_next;
  logic [TX_SUM_W-1:0]              sum_q;
  logic [SCALED_W-1:0]              scaled;
  logic [EXCESS_W-1:0]              excess;
  logic [ TX_Y_W-1:0]               y_next;

  if (TX_TAPS != 8) begin : g_taps_check
    $error("the sum is laid out for 8 taps");
  end

  // ---------------------------------------------------------------------------
  // Products and pair sums
  // ---------------------------------------------------------------------------
  // Tap k reads entry TX_TAPS - 1 - k of the window slice.
  for (genvar k = 0; k < TX_TAPS; k++) begin : g_tap
    localparam int ENTRY = TX_TAPS - 1 - k;

    assign product[k] = nonzero[ENTRY] ? multiple[k][{negative[ENTRY], triple[ENTRY]}] : '0;
  end

  for (genvar j = 0; j < PAIRS; j++) begin : g_pair
    assign pair_next[j] = PAIR_W'(signed'(product[2*j])) + PAIR_W'(signed'(product[2*j+1]));
  end

  always_ff @(posedge clk) begin
    pair_q <= pair_next;
  end

  // ---------------------------------------------------------------------------
  // Exact sum
  // ---------------------------------------------------------------------------
  assign sum_next = (TX_SUM_W'(signed'(pair_q[0])) + TX_SUM_W'(signed'(pair_q[1])))
                  + (TX_SUM_W'(signed'(pair_q[2])) + TX_SUM_W'(signed'(pair_q[3])));

  always_ff @(posedge clk) begin
    sum_q <= sum_next;
  end

  // ---------------------------------------------------------------------------
  // Rounding and saturation
  // ---------------------------------------------------------------------------
  // The sum is at least one bit short of overflowing, so adding the half
  // never wraps.
  assign scaled = SCALED_W'(signed'(sum_q + HALF) >>> TX_FFE_SHIFT);
  assign excess = scaled[SCALED_W-1-:EXCESS_W];

  always_comb begin
    if (excess == '0 || excess == '1) begin
      y_next = scaled[TX_Y_W-1:0];
    end else if (scaled[SCALED_W-1]) begin
      y_next = {1'b1, {(TX_Y_W - 1) {1'b0}}};
    end else begin
      y_next = {1'b0, {(TX_Y_W - 1) {1'b1}}};
    end
  end

  always_ff @(posedge clk) begin
    y <= y_next;
  end

endmodule
