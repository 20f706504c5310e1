// =============================================================================
// dm_adapt_error.sv : error sign against the target at one position
// =============================================================================

module dm_adapt_error
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic [          LANES-1:0][  Y_W-1:0] y,
    input  logic [          LANES-1:0][SYM_W-1:0] sym,
    input  logic [          LANES-1:0]            select,
    input  logic [        SCALE_W-1:0]            scale,
    input  logic [        ALPHA_W-1:0]            alpha,
    input  logic [SCALE_W+ALPHA_W-1:0]            product,
    output logic                                  error_pos,
    output logic                                  error_neg,
    output logic                                  target_pos,
    output logic                                  previous_pos
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int PRODUCT_W = SCALE_W + ALPHA_W;
  localparam int LEVEL_W = SCALE_W + 3;
  localparam int PULL_W = PRODUCT_W + 3;
  localparam int DIFF_W = LEVEL_W + TARGET_FRAC + 2;
  localparam int HALF = 1 << (TARGET_FRAC - 1);

  // With |a| = 1 and |a'| = 3 of opposite sign, 256a + alpha a' takes the
  // sign of a' from this alpha on
  localparam int ALPHA_FLIP = (1 << TARGET_FRAC) / 3 + 1;

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [PULL_W-1:0] pull_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  // ---------------------------------------------------------------------------
  // Position pick
  // ---------------------------------------------------------------------------
  logic [  Y_W-1:0] y_pick;
  logic [SYM_W-1:0] current;
  logic [SYM_W-1:0] previous;

  always_comb begin
    y_pick   = '0;
    current  = '0;
    previous = '0;
    for (int p = 1; p < LANES; p++) begin
      y_pick   = y_pick | (y[p] & {Y_W{select[p]}});
      current  = current | (sym[p] & {SYM_W{select[p]}});
      previous = previous | (sym[p-1] & {SYM_W{select[p]}});
    end
  end

  // ---------------------------------------------------------------------------
  // Target terms
  // ---------------------------------------------------------------------------
  // t = L a + ((P a' + 128) >> 8) with P = L alpha, because 256 L a leaves
  // the rounding untouched.
  level_t scale1;
  level_t scale3;
  pull_t  product1;
  pull_t  product3;
  level_t level_term;
  pull_t  pull_term;

  assign scale1   = LEVEL_W'(scale);
  assign scale3   = LEVEL_W'(scale) + LEVEL_W'({scale, 1'b0});
  assign product1 = PULL_W'(product);
  assign product3 = PULL_W'(product) + PULL_W'({product, 1'b0});

  always_comb begin
    case (current)
      SYM_M3:  level_term = -scale3;
      SYM_M1:  level_term = -scale1;
      SYM_P1:  level_term = scale1;
      default: level_term = scale3;
    endcase

    case (previous)
      SYM_M3:  pull_term = -product3;
      SYM_M1:  pull_term = -product1;
      SYM_P1:  pull_term = product1;
      default: pull_term = product3;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Error sign
  // ---------------------------------------------------------------------------
  // With D = 256 (y - L a) - P a', y is above t when D > 128 and below t
  // when D <= -128. Each test is folded into one sum so it costs one carry
  // chain.
  diff_t offset;
  diff_t scaled;
  diff_t above;
  diff_t below;

  assign offset = DIFF_W'(signed'(y_pick)) - DIFF_W'(level_term);
  assign scaled = offset <<< TARGET_FRAC;
  assign above = scaled - DIFF_W'(pull_term) - DIFF_W'(HALF + 1);
  assign below = scaled - DIFF_W'(pull_term) + DIFF_W'(HALF - 1);

  assign error_pos = !above[DIFF_W-1];
  assign error_neg = below[DIFF_W-1];

  // ---------------------------------------------------------------------------
  // Update directions
  // ---------------------------------------------------------------------------
  logic inner;
  logic outer_previous;
  logic flip;

  assign inner = current[1] ^ current[0];
  assign outer_previous = previous[1] ~^ previous[0];
  assign flip = inner && outer_previous && (current[1] != previous[1]) &&
                (int'(alpha) >= ALPHA_FLIP);

  assign target_pos = current[1] ^ flip;
  assign previous_pos = previous[1];

endmodule
