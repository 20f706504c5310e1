// =============================================================================
// dm_adapt_error.sv : error sign against the target at one position
// =============================================================================

module dm_adapt_error
  import dm_pkg::*;
#(
    parameter int LANES  = LANE_WIDTH_DEFAULT,
    parameter int STATES = MLSE_STATES
) (
    input  logic        [          LANES-1:0][  Y_W-1:0] y,
    input  logic        [          LANES-1:0][SYM_W-1:0] sym,
    input  logic        [          LANES-1:0]            select,
    input  logic        [        SCALE_W-1:0]            scale,
    input  logic        [        ALPHA_W-1:0]            alpha,
    input  logic        [SCALE_W+ALPHA_W-1:0]            product,
    input  logic signed [         BETA_W-1:0]            beta,
    input  logic signed [ SCALE_W+BETA_W-1:0]            beta_product,
    output logic                                         error_pos,
    output logic                                         error_neg,
    output logic                                         target_pos,
    output logic                                         target_neg,
    output logic                                         prior_valid,
    output logic                                         prior_pos,
    output logic                                         prior_neg,
    output logic                                         second_valid,
    output logic                                         second_pos,
    output logic                                         second_neg
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int PRODUCT_W = SCALE_W + ALPHA_W;
  localparam int LEVEL_W = SCALE_W + 3;
  localparam int PULL_W = PRODUCT_W + 3;
  localparam int DIFF_W = LEVEL_W + TARGET_FRAC + 2;
  localparam int HALF = 1 << (TARGET_FRAC - 1);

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

  if (STATES == MLSE_WIDE_STATES) begin : g_wide
    // -------------------------------------------------------------------------
    // Wide picks
    // -------------------------------------------------------------------------
    // Positions start at 2, so p - 2 always exists. The prior sign at p - 1
    // needs p - 3 and the second sign at p - 2 needs p - 4.
    localparam int BETA_PRODUCT_W = SCALE_W + BETA_W;
    localparam int BETA_PULL_W = BETA_PRODUCT_W + 2;
    localparam int SIGN_W = TARGET_FRAC + 4;

    typedef logic signed [BETA_PULL_W-1:0] beta_pull_t;
    typedef logic signed [SIGN_W-1:0] sign_t;

    logic [  Y_W-1:0] y_second;
    logic [SYM_W-1:0] third;
    logic [SYM_W-1:0] fourth;

    always_comb begin
      y_second = '0;
      third    = '0;
      fourth   = '0;
      for (int p = 2; p < LANES; p++) begin
        y_second = y_second | (y[p-2] & {Y_W{select[p]}});
      end
      for (int p = 3; p < LANES; p++) begin
        third = third | (sym[p-3] & {SYM_W{select[p]}});
      end
      for (int p = 4; p < LANES; p++) begin
        fourth = fourth | (sym[p-4] & {SYM_W{select[p]}});
      end
    end

    assign prior_valid  = !select[2];
    assign second_valid = !select[2] && !select[3];

    // -------------------------------------------------------------------------
    // Beta terms
    // -------------------------------------------------------------------------
    // Q = L beta joins P a' as Q a'', so t = L a + ((P a' + Q a'' + 128) >> 8)
    beta_pull_t beta_product1;
    beta_pull_t beta_product3;

    assign beta_product1 = BETA_PULL_W'(beta_product);
    assign beta_product3 = BETA_PULL_W'(beta_product) + (BETA_PULL_W'(beta_product) <<< 1);

    function automatic beta_pull_t beta_term(input logic [SYM_W-1:0] symbol);
      case (symbol)
        SYM_M3:  return -beta_product3;
        SYM_M1:  return -beta_product1;
        SYM_P1:  return beta_product1;
        default: return beta_product3;
      endcase
    endfunction

    function automatic logic [1:0] error_sign(
        input logic [Y_W-1:0] sample, input logic [SYM_W-1:0] symbol,
        input logic [SYM_W-1:0] symbol_before, input logic [SYM_W-1:0] symbol_second);
      diff_t offset;
      diff_t scaled;
      diff_t rest;
      diff_t above;
      diff_t below;
      offset = DIFF_W'(signed'(sample)) - DIFF_W'(level_term(symbol));
      scaled = offset <<< TARGET_FRAC;
      rest   = scaled - DIFF_W'(pull_term(symbol_before)) - DIFF_W'(beta_term(symbol_second));
      above  = rest - DIFF_W'(HALF + 1);
      below  = rest + DIFF_W'(HALF - 1);
      return {!above[DIFF_W-1], below[DIFF_W-1]};
    endfunction

    assign {error_pos, error_neg}   = error_sign(y_pick, current, previous, before_previous);
    assign {prior_pos, prior_neg}   = error_sign(y_prior, previous, before_previous, third);
    assign {second_pos, second_neg} = error_sign(y_second, before_previous, third, fourth);

    // -------------------------------------------------------------------------
    // Scale direction
    // -------------------------------------------------------------------------
    // The sign of 256 a + alpha a' + beta a'' is formed exactly. It can be 0,
    // and then L takes no step.
    sign_t alpha1;
    sign_t alpha3;
    sign_t beta1;
    sign_t beta3;
    sign_t alpha_level;
    sign_t beta_level;
    sign_t current_level;
    sign_t level_sum;

    assign alpha1 = SIGN_W'(alpha);
    assign alpha3 = SIGN_W'(alpha) + SIGN_W'({alpha, 1'b0});
    assign beta1  = SIGN_W'(beta);
    assign beta3  = SIGN_W'(beta) + (SIGN_W'(beta) <<< 1);

    always_comb begin
      case (current)
        SYM_M3:  current_level = -sign_t'(3 << TARGET_FRAC);
        SYM_M1:  current_level = -sign_t'(1 << TARGET_FRAC);
        SYM_P1:  current_level = sign_t'(1 << TARGET_FRAC);
        default: current_level = sign_t'(3 << TARGET_FRAC);
      endcase
      case (previous)
        SYM_M3:  alpha_level = -alpha3;
        SYM_M1:  alpha_level = -alpha1;
        SYM_P1:  alpha_level = alpha1;
        default: alpha_level = alpha3;
      endcase
      case (before_previous)
        SYM_M3:  beta_level = -beta3;
        SYM_M1:  beta_level = -beta1;
        SYM_P1:  beta_level = beta1;
        default: beta_level = beta3;
      endcase
    end

    assign level_sum  = current_level + alpha_level + beta_level;
    assign target_pos = !level_sum[SIGN_W-1] && (level_sum != '0);
    assign target_neg = level_sum[SIGN_W-1];

  end else begin : g_pair
    assign prior_valid = !select[1];

    // -------------------------------------------------------------------------
    // Error signs
    // -------------------------------------------------------------------------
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

    // -------------------------------------------------------------------------
    // Scale direction
    // -------------------------------------------------------------------------
    // With |a| = 1 and |a'| = 3 of opposite sign, 256a + alpha a' takes the
    // sign of a' from this alpha on
    localparam int ALPHA_FLIP = (1 << TARGET_FRAC) / 3 + 1;

    logic inner;
    logic outer_previous;
    logic flip;

    assign inner = current[1] ^ current[0];
    assign outer_previous = previous[1] ~^ previous[0];
    assign flip = inner && outer_previous && (current[1] != previous[1]) &&
                  (int'(alpha) >= ALPHA_FLIP);

    assign target_pos = current[1] ^ flip;
    assign target_neg = !target_pos;

    // The four-state target has no beta term and no second sign
    logic unused_beta;

    assign unused_beta  = ^{beta, beta_product};
    assign second_valid = 1'b0;
    assign second_pos   = 1'b0;
    assign second_neg   = 1'b0;
  end

endmodule
