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

  localparam int HALF = 1 << (TARGET_FRAC - 1);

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

  if (STATES == MLSE_WIDE_STATES) begin : g_wide
    // -------------------------------------------------------------------------
    // Wide picks
    // -------------------------------------------------------------------------
    // Positions start at 2, so p - 2 always exists. The prior sign at p - 1
    // needs p - 3 and the second sign at p - 2 needs p - 4.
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
    // Targets per symbol triple
    // -------------------------------------------------------------------------
    // Every target t = L a + ((P a' + Q a'' + 128) >> 8), with P = L alpha
    // and Q = L beta, is formed from registers beside the position picks, so
    // only a select and a compare follow the late-tap symbols. The sign of
    // 256 a + alpha a' + beta a'' is formed the same way. It can be 0, and
    // then L takes no step.
    localparam int PAIRS = MLSE_WIDE_ENTRIES / 4;
    localparam int PULL_SUM_W = SCALE_W + ALPHA_W + 4;
    localparam int TARGET_W = Y_W + 4;
    localparam int LEAN_W = TARGET_FRAC + 4;

    typedef logic signed [TARGET_W-1:0] target_t;
    typedef logic signed [LEAN_W-1:0] lean_t;

    target_t                         pull_of  [            PAIRS];
    lean_t                           lean_of  [            PAIRS];
    target_t                         target_of[MLSE_WIDE_ENTRIES];
    logic    [MLSE_WIDE_ENTRIES-1:0] rises;
    logic    [MLSE_WIDE_ENTRIES-1:0] falls;

    for (genvar j = 0; j < PAIRS; j++) begin : g_tail
      localparam int PREVIOUS = 2 * (j / 4) - 3;
      localparam int BEFORE = 2 * (j % 4) - 3;

      logic signed [PULL_SUM_W-1:0] pull_sum;

      assign pull_sum = PULL_SUM_W'(PREVIOUS) * $signed(
          PULL_SUM_W'(product)
      ) + PULL_SUM_W'(BEFORE) * PULL_SUM_W'(beta_product) + PULL_SUM_W'(HALF);
      assign pull_of[j] = TARGET_W'(pull_sum >>> TARGET_FRAC);
      assign lean_of[j] = LEAN_W'(PREVIOUS) * $signed(
          LEAN_W'(alpha)
      ) + LEAN_W'(BEFORE) * LEAN_W'(beta);
    end

    for (genvar i = 0; i < MLSE_WIDE_ENTRIES; i++) begin : g_triple
      localparam int LEVEL = 2 * (i / PAIRS) - 3;
      localparam int EDGE = -LEVEL * (1 << TARGET_FRAC);

      assign target_of[i] = TARGET_W'(LEVEL) * $signed(TARGET_W'(scale)) + pull_of[i%PAIRS];
      assign rises[i]     = lean_of[i%PAIRS] > LEAN_W'(EDGE);
      assign falls[i]     = lean_of[i%PAIRS] < LEAN_W'(EDGE);
    end

    // -------------------------------------------------------------------------
    // Error signs and scale direction
    // -------------------------------------------------------------------------
    logic [LEVEL_WIDE_INDEX_W-1:0] index_now;
    logic [LEVEL_WIDE_INDEX_W-1:0] index_prior;
    logic [LEVEL_WIDE_INDEX_W-1:0] index_second;

    assign index_now    = {current, previous, before_previous};
    assign index_prior  = {previous, before_previous, third};
    assign index_second = {before_previous, third, fourth};

    function automatic logic [1:0] error_sign(input logic [Y_W-1:0] sample, input target_t target);
      target_t wide_sample;
      wide_sample = TARGET_W'(signed'(sample));
      return {wide_sample > target, wide_sample < target};
    endfunction

    assign {prior_pos, prior_neg} = error_sign(y_prior, target_of[index_prior]);
    assign {second_pos, second_neg} = error_sign(y_second, target_of[index_second]);

    assign target_pos = rises[index_now];
    assign target_neg = falls[index_now];

    // The sign at p is compared with every target beside the symbol picks,
    // so the symbols select two bits instead of a target word. It feeds the
    // tap accumulators and is the late path of the unit.
    target_t                         y_wide;
    logic    [MLSE_WIDE_ENTRIES-1:0] above_of;
    logic    [MLSE_WIDE_ENTRIES-1:0] below_of;

    assign y_wide = TARGET_W'(signed'(y_pick));

    for (genvar i = 0; i < MLSE_WIDE_ENTRIES; i++) begin : g_compare
      assign above_of[i] = y_wide > target_of[i];
      assign below_of[i] = y_wide < target_of[i];
    end

    assign error_pos = above_of[index_now];
    assign error_neg = below_of[index_now];

  end else begin : g_pair
    // -------------------------------------------------------------------------
    // Widths
    // -------------------------------------------------------------------------
    localparam int PRODUCT_W = SCALE_W + ALPHA_W;
    localparam int LEVEL_W = SCALE_W + 3;
    localparam int PULL_W = PRODUCT_W + 3;
    localparam int DIFF_W = LEVEL_W + TARGET_FRAC + 2;

    // With |a| = 1 and |a'| = 3 of opposite sign, 256a + alpha a' takes the
    // sign of a' from this alpha on
    localparam int ALPHA_FLIP = (1 << TARGET_FRAC) / 3 + 1;

    typedef logic signed [LEVEL_W-1:0] level_t;
    typedef logic signed [PULL_W-1:0] pull_t;
    typedef logic signed [DIFF_W-1:0] diff_t;

    assign prior_valid = !select[1];

    // -------------------------------------------------------------------------
    // Target terms
    // -------------------------------------------------------------------------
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
    logic inner;
    logic outer_previous;
    logic flip;

    assign inner = current[1] ^ current[0];
    assign outer_previous = previous[1] ~^ previous[0];
    assign flip = inner && outer_previous && (current[1] != previous[1]) &&
                  (int'(alpha) >= ALPHA_FLIP);

    assign target_pos = current[1] ^ flip;

    // The four-state target has no beta term and no second sign
    logic unused_beta;

    assign unused_beta  = ^{beta, beta_product};
    assign target_neg   = !target_pos;
    assign second_valid = 1'b0;
    assign second_pos   = 1'b0;
    assign second_neg   = 1'b0;
  end

endmodule
