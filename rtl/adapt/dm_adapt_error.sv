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
    output logic                                  prior_valid,
    output logic                                  prior_pos,
    output logic                                  prior_neg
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
  // Position picks
  // ---------------------------------------------------------------------------
  // The prior pick is position p - 1 with its own previous symbol p - 2, so
  // it exists from p = 2 on.
  logic [  Y_W-1:0] y_pick;
  logic [SYM_W-1:0] current;
  logic [SYM_W-1:0] previous;
  logic [  Y_W-1:0] y_prior;
  logic [SYM_W-1:0] before_previous;

  always_comb begin
    y_pick          = '0;
    current         = '0;
    previous        = '0;
    y_prior         = '0;
    before_previous = '0;
    for (int p = 1; p < LANES; p++) begin
      y_pick   = y_pick | (y[p] & {Y_W{select[p]}});
      current  = current | (sym[p] & {SYM_W{select[p]}});
      previous = previous | (sym[p-1] & {SYM_W{select[p]}});
      y_prior  = y_prior | (y[p-1] & {Y_W{select[p]}});
    end
    for (int p = 2; p < LANES; p++) begin
      before_previous = before_previous | (sym[p-2] & {SYM_W{select[p]}});
    end
  end

  assign prior_valid = !select[1];

  // ---------------------------------------------------------------------------
  // Target terms
  // ---------------------------------------------------------------------------
  // t = L a + ((P a' + 128) >> 8) with P = L alpha, because 256 L a leaves
  // the rounding untouched.
  level_t scale1;
  level_t scale3;
  pull_t  product1;
  pull_t  product3;

  assign scale1   = LEVEL_W'(scale);
  assign scale3   = LEVEL_W'(scale) + LEVEL_W'({scale, 1'b0});
  assign product1 = PULL_W'(product);
  assign product3 = PULL_W'(product) + PULL_W'({product, 1'b0});

  function automatic level_t level_term(input logic [SYM_W-1:0] symbol);
    case (symbol)
      SYM_M3:  return -scale3;
      SYM_M1:  return -scale1;
      SYM_P1:  return scale1;
      default: return scale3;
    endcase
  endfunction

  function automatic pull_t pull_term(input logic [SYM_W-1:0] symbol);
    case (symbol)
      SYM_M3:  return -product3;
      SYM_M1:  return -product1;
      SYM_P1:  return product1;
      default: return product3;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Error signs
  // ---------------------------------------------------------------------------
  // With D = 256 (y - L a) - P a', y is above t when D > 128 and below t
  // when D <= -128. Each test is folded into one sum so it costs one carry
  // chain.
  function automatic logic [1:0] error_sign(input logic [Y_W-1:0] sample,
                                            input logic [SYM_W-1:0] symbol,
                                            input logic [SYM_W-1:0] symbol_before);
    diff_t offset;
    diff_t scaled;
    diff_t above;
    diff_t below;
    offset = DIFF_W'(signed'(sample)) - DIFF_W'(level_term(symbol));
    scaled = offset <<< TARGET_FRAC;
    above  = scaled - DIFF_W'(pull_term(symbol_before)) - DIFF_W'(HALF + 1);
    below  = scaled - DIFF_W'(pull_term(symbol_before)) + DIFF_W'(HALF - 1);
    return {!above[DIFF_W-1], below[DIFF_W-1]};
  endfunction

  assign {error_pos, error_neg} = error_sign(y_pick, current, previous);
  assign {prior_pos, prior_neg} = error_sign(y_prior, previous, before_previous);

  // ---------------------------------------------------------------------------
  // Scale direction
  // ---------------------------------------------------------------------------
  logic inner;
  logic outer_previous;
  logic flip;

  assign inner = current[1] ^ current[0];
  assign outer_previous = previous[1] ~^ previous[0];
  assign flip = inner && outer_previous && (current[1] != previous[1]) &&
                (int'(alpha) >= ALPHA_FLIP);

  assign target_pos = current[1] ^ flip;

endmodule
