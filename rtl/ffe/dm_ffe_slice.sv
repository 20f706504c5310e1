// =============================================================================
// dm_ffe_slice.sv : partial products and tree of one position
// =============================================================================

module dm_ffe_slice
  import dm_pkg::*;
#(
    parameter int DIGITS = SAMPLE_W / 2,
    parameter int MULT_W = COEF_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic [TAPS-1:0][DIGITS-1:0] nonzero  /*verilator public_flat_rd*/,
    input logic [TAPS-1:0][DIGITS-1:0][1:0] select  /*verilator public_flat_rd*/,
    input logic [TAPS-1:0][3:0][MULT_W-1:0] multiple,
    output logic [Y_W-1:0] y  /*verilator public_flat_rd*/
);

  // Keep this module a cell with its per-position ports as variables, so
  // simulation compiles one copy of its code for every position.
  /*verilator no_inline_module*/

  localparam int ROWS = TAPS * DIGITS;
  localparam int MID_ROWS = ROWS / 16;
  localparam int LOW_ROWS = 4;

  // Rows are a whole word wide so simulation moves words, not bit fields.
  // Only the low FFE_SUM_W bits carry the sum, and synthesis drops the rest.
  localparam int ROW_W = 32;
  localparam int LOW_MASK = (1 << (2 * (DIGITS - 1))) - 1;
  localparam int HIGH_MASK = ~((1 << MULT_W) - 1);

  // Every row carries its sign bit inverted, which adds 2**(2i + MULT_W - 1)
  // per row. The bias takes that back and adds the rounding half.
  localparam int SIGN_SUM = TAPS * (((1 << (2 * DIGITS)) - 1) / 3) * (1 << (MULT_W - 1));
  localparam int HALF = 1 << (FFE_SHIFT - 1);
  localparam logic [FFE_SUM_W-1:0] BIAS = FFE_SUM_W'(HALF - SIGN_SUM);

  if ((int'(BIAS) & ~LOW_MASK & ~HIGH_MASK) != 0) begin : g_bias_check
    $error("the tree bias collides with a partial product row");
  end
  if (ROWS != 128) begin : g_rows_check
    $error("the tree is laid out for 128 partial products");
  end

  logic [    ROWS-1:0][ROW_W-1:0] level0;
  logic [  ROWS/2-1:0][ROW_W-1:0] level1;
  logic [  ROWS/4-1:0][ROW_W-1:0] level2;
  logic [  ROWS/8-1:0][ROW_W-1:0] level3;
  logic [MID_ROWS-1:0][ROW_W-1:0] level4;
  logic [MID_ROWS-1:0][ROW_W-1:0] middle_q;
  logic [LOW_ROWS-1:0][ROW_W-1:0] level5;
  logic [         1:0][ROW_W-1:0] level6;
  logic [         1:0][ROW_W-1:0] final_q;
  logic [     Y_W-1:0]            y_next;

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  // Row k*DIGITS + i holds digit i of the sample under tap k, so the four
  // rows of a first-level group share one weight.
  for (genvar i = 0; i < DIGITS; i++) begin : g_digit
    for (genvar k = 0; k < TAPS; k++) begin : g_tap
      localparam int ENTRY = TAPS - 1 - k;
      localparam int ROW = k * DIGITS + i;

      logic [MULT_W-1:0] product;
      logic [ ROW_W-1:0] placed;

      assign product = nonzero[ENTRY][i] ? multiple[k][select[ENTRY][i]] : '0;
      assign placed  = ROW_W'({~product[MULT_W-1], product[MULT_W-2:0]}) << (2 * i);

      if (k == 0 && i == 0) begin : g_bias_high
        assign level0[ROW] = placed | ROW_W'(BIAS & FFE_SUM_W'(HIGH_MASK));
      end else if (k == 0 && i == DIGITS - 1) begin : g_bias_low
        assign level0[ROW] = placed | ROW_W'(BIAS & FFE_SUM_W'(LOW_MASK));
      end else begin : g_plain
        assign level0[ROW] = placed;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tree, first four levels
  // ---------------------------------------------------------------------------
  // A level takes one row from each quarter of its input per group and
  // writes the sums to its lower half and the carries to its upper half.
  dm_ffe_compress42 #(
      .GROUPS(ROWS / 4),
      .WIDTH (ROW_W),
      .USED  (FFE_SUM_W)
  ) u_level1 (
      .in0  (level0[0+:ROWS/4]),
      .in1  (level0[ROWS/4+:ROWS/4]),
      .in2  (level0[ROWS/2+:ROWS/4]),
      .in3  (level0[3*ROWS/4+:ROWS/4]),
      .sum  (level1[0+:ROWS/4]),
      .carry(level1[ROWS/4+:ROWS/4])
  );

  dm_ffe_compress42 #(
      .GROUPS(ROWS / 8),
      .WIDTH (ROW_W),
      .USED  (FFE_SUM_W)
  ) u_level2 (
      .in0  (level1[0+:ROWS/8]),
      .in1  (level1[ROWS/8+:ROWS/8]),
      .in2  (level1[ROWS/4+:ROWS/8]),
      .in3  (level1[3*ROWS/8+:ROWS/8]),
      .sum  (level2[0+:ROWS/8]),
      .carry(level2[ROWS/8+:ROWS/8])
  );

  dm_ffe_compress42 #(
      .GROUPS(ROWS / 16),
      .WIDTH (ROW_W),
      .USED  (FFE_SUM_W)
  ) u_level3 (
      .in0  (level2[0+:ROWS/16]),
      .in1  (level2[ROWS/16+:ROWS/16]),
      .in2  (level2[ROWS/8+:ROWS/16]),
      .in3  (level2[3*ROWS/16+:ROWS/16]),
      .sum  (level3[0+:ROWS/16]),
      .carry(level3[ROWS/16+:ROWS/16])
  );

  dm_ffe_compress42 #(
      .GROUPS(ROWS / 32),
      .WIDTH (ROW_W),
      .USED  (FFE_SUM_W)
  ) u_level4 (
      .in0  (level3[0+:ROWS/32]),
      .in1  (level3[ROWS/32+:ROWS/32]),
      .in2  (level3[ROWS/16+:ROWS/32]),
      .in3  (level3[3*ROWS/32+:ROWS/32]),
      .sum  (level4[0+:ROWS/32]),
      .carry(level4[ROWS/32+:ROWS/32])
  );

  always_ff @(posedge clk) begin
    middle_q <= level4;
  end

  // ---------------------------------------------------------------------------
  // Tree, last two levels
  // ---------------------------------------------------------------------------
  dm_ffe_compress42 #(
      .GROUPS(2),
      .WIDTH (ROW_W),
      .USED  (FFE_SUM_W)
  ) u_level5 (
      .in0  (middle_q[1:0]),
      .in1  (middle_q[3:2]),
      .in2  (middle_q[5:4]),
      .in3  (middle_q[7:6]),
      .sum  (level5[1:0]),
      .carry(level5[3:2])
  );

  dm_ffe_compress42 #(
      .GROUPS(1),
      .WIDTH (ROW_W),
      .USED  (FFE_SUM_W)
  ) u_level6 (
      .in0  (level5[0]),
      .in1  (level5[1]),
      .in2  (level5[2]),
      .in3  (level5[3]),
      .sum  (level6[0]),
      .carry(level6[1])
  );

  always_ff @(posedge clk) begin
    final_q <= level6;
  end

  // ---------------------------------------------------------------------------
  // Final add and output
  // ---------------------------------------------------------------------------
  dm_ffe_round #(
      .WIDTH(ROW_W)
  ) u_round (
      .sum  (final_q[0]),
      .carry(final_q[1]),
      .y    (y_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      y <= '0;
    end else begin
      y <= valid ? y_next : '0;
    end
  end

endmodule
