// =============================================================================
// dm_seq_lock.sv : lock test window counts of unreliable symbols
// =============================================================================

module dm_seq_lock
  import dm_pkg::*;
#(
    parameter int LANES  = LANE_WIDTH_DEFAULT,
    parameter int STATES = MLSE_STATES
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
           dm_decision_if.snk                                      early_tap,
           dm_decision_if.snk                                      late_tap,
    input  logic                                                   tap_late,
    input  logic                                                   clear,
    input  logic                                                   window_end,
    input  logic              [                  SEQ_THRESH_W-1:0] thresh,
    input  logic                                                   prop_valid,
    input  logic              [                    CDR_PROP_W-1:0] prop,
    input  logic              [                   SEQ_DRIFT_W-1:0] drift,
    input  logic              [                       SCALE_W-1:0] scale,
    input  logic              [                       ALPHA_W-1:0] alpha,
    input  logic signed       [                        BETA_W-1:0] beta,
    output logic              [$clog2(SEQ_LOCK_POSITIONS + 1)-1:0] count,
    output logic              [                    SEQ_THRESH_W:0] running,
    output logic                                                   good
);

  localparam int UNRELIABLE_W = $clog2(SEQ_LOCK_POSITIONS + 1);
  localparam int SUM_W = SEQ_THRESH_W + 1;
  localparam logic [SUM_W-1:0] SUM_MAX = '1;

  // A window spans at most 2**15 cycles, whatever WIN_LOG2 does in between,
  // so the drift sum of one P per cycle is exact in this width
  localparam int DRIFT_SUM_W = CDR_PROP_W + SEQ_TIMER_W;
  localparam int DRIFT_FRAC = PHASE_FRAC;

  localparam int PRODUCT_W = SCALE_W + ALPHA_W;

  // Positions 0 to 31 take part in the test, and the last symbol of a
  // vector is carried to position 0 of the next
  logic unused_taps;
  assign unused_taps = ^{early_tap.mlse, late_tap.mlse};

  if (LANES > SEQ_LOCK_POSITIONS) begin : g_upper
    logic unused_upper;
    assign unused_upper = ^{
        early_tap.rel[LANES-1:SEQ_LOCK_POSITIONS],
        late_tap.rel[LANES-1:SEQ_LOCK_POSITIONS],
        early_tap.y[LANES-1:SEQ_LOCK_POSITIONS],
        late_tap.y[LANES-1:SEQ_LOCK_POSITIONS],
        early_tap.sym[LANES-1:SEQ_LOCK_POSITIONS],
        late_tap.sym[LANES-1:SEQ_LOCK_POSITIONS]
    };
  end

  // ---------------------------------------------------------------------------
  // Selected tap
  // ---------------------------------------------------------------------------
  logic                                     tap_valid;
  logic [SEQ_LOCK_POSITIONS-1:0]            tap_rel;
  logic [SEQ_LOCK_POSITIONS-1:0][  Y_W-1:0] tap_y;
  logic [SEQ_LOCK_POSITIONS-1:0][SYM_W-1:0] tap_sym;
  logic [             SYM_W-1:0]            tap_last;
  logic [             SYM_W-1:0]            carry_q;
  logic [SEQ_LOCK_POSITIONS-1:0]            far;
  logic [SEQ_LOCK_POSITIONS-1:0]            flags_q;
  logic [      UNRELIABLE_W-1:0]            unreliable;
  logic [      UNRELIABLE_W-1:0]            count_q;

  assign tap_valid = tap_late ? late_tap.valid : early_tap.valid;
  assign tap_rel   = tap_late ? late_tap.rel[SEQ_LOCK_POSITIONS-1:0] :
                                early_tap.rel[SEQ_LOCK_POSITIONS-1:0];
  assign tap_y     = tap_late ? late_tap.y[SEQ_LOCK_POSITIONS-1:0] :
                                early_tap.y[SEQ_LOCK_POSITIONS-1:0];
  assign tap_sym   = tap_late ? late_tap.sym[SEQ_LOCK_POSITIONS-1:0] :
                                early_tap.sym[SEQ_LOCK_POSITIONS-1:0];
  assign tap_last = tap_late ? late_tap.sym[LANES-1] : early_tap.sym[LANES-1];

  // ---------------------------------------------------------------------------
  // Error bounds per symbol pair
  // ---------------------------------------------------------------------------
  // A position is unreliable for the test when y lies more than S - 3S/8
  // from the target t = round(S (256 a + alpha a') / 256) of its decisions.
  // The scale and alpha are registered, and so are the bounds t +- that
  // limit, which keeps the multiply between flops. The bounds follow the
  // inputs two cycles late.
  logic [  SCALE_W-1:0] scale_q;
  logic [  ALPHA_W-1:0] alpha_q;
  logic [PRODUCT_W-1:0] product;
  logic [  SCALE_W-1:0] limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_q <= '0;
      alpha_q <= '0;
    end else begin
      scale_q <= scale;
      alpha_q <= alpha;
    end
  end

  assign product = PRODUCT_W'(scale_q) * PRODUCT_W'(alpha_q);
  assign limit   = scale_q - SCALE_W'((SCALE_W + 2)'(scale_q) * 3 >> 3);

  if (STATES == MLSE_WIDE_STATES) begin : g_wide
    // -------------------------------------------------------------------------
    // Bounds per symbol triple
    // -------------------------------------------------------------------------
    // The target gains S B' a'' with B' the beta of the loops, registered
    // like alpha. It splits exactly into t = S a + R(a', a'') with
    // R = (S A a' + S B' a'' + 128) >> 8, because 256 S a leaves the rounding
    // untouched. The bounds are kept as R -+ B for the 16 pairs (a', a''),
    // and every position takes S a off its y before the compare, which needs
    // a quarter of the bound selects of a table per triple.
    localparam int PAIRS = MLSE_WIDE_ENTRIES / 4;
    localparam int LEVELS = 4;
    localparam int BETA_PRODUCT_W = SCALE_W + BETA_W;
    localparam int PULL_SUM_W = PRODUCT_W + 4;
    localparam int BOUND_W = Y_W + 3;

    logic signed [        BETA_W-1:0] beta_q;
    logic signed [BETA_PRODUCT_W-1:0] beta_product;
    logic signed [       BOUND_W-1:0] level_q        [LEVELS];
    logic signed [       BOUND_W-1:0] lower_q        [ PAIRS];
    logic signed [       BOUND_W-1:0] upper_q        [ PAIRS];
    logic        [         SYM_W-1:0] tap_second;
    logic        [         SYM_W-1:0] carry_second_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beta_q <= '0;
      end else begin
        beta_q <= beta;
      end
    end

    assign beta_product = signed'({1'b0, scale_q}) * BETA_PRODUCT_W'(beta_q);

    for (genvar k = 0; k < LEVELS; k++) begin : g_level
      localparam int LEVEL = 2 * k - 3;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          level_q[k] <= '0;
        end else begin
          level_q[k] <= BOUND_W'(LEVEL) * $signed(BOUND_W'(scale_q));
        end
      end
    end

    for (genvar j = 0; j < PAIRS; j++) begin : g_tail
      localparam int PREVIOUS = 2 * (j / 4) - 3;
      localparam int BEFORE = 2 * (j % 4) - 3;

      logic signed [PULL_SUM_W-1:0] pull_sum;
      logic signed [   BOUND_W-1:0] pull;

      assign pull_sum = PULL_SUM_W'(PREVIOUS) * $signed(
          PULL_SUM_W'(product)
      ) + PULL_SUM_W'(BEFORE) * PULL_SUM_W'(beta_product) + PULL_SUM_W'(128);
      assign pull = BOUND_W'(pull_sum >>> 8);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          lower_q[j] <= '0;
          upper_q[j] <= '0;
        end else begin
          lower_q[j] <= pull - $signed(BOUND_W'(limit));
          upper_q[j] <= pull + $signed(BOUND_W'(limit));
        end
      end
    end

    // Position 0 takes the last two symbols of the previous valid vector and
    // position 1 the last one
    assign tap_second = tap_late ? late_tap.sym[LANES-2] : early_tap.sym[LANES-2];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        carry_second_q <= '0;
      end else if (tap_valid) begin
        carry_second_q <= tap_second;
      end
    end

    always_comb begin
      for (int p = 0; p < SEQ_LOCK_POSITIONS; p++) begin
        logic        [  SYM_W-1:0] previous;
        logic        [  SYM_W-1:0] earlier;
        logic        [2*SYM_W-1:0] pair;
        logic signed [BOUND_W-1:0] offset;
        previous = (p == 0) ? carry_q : tap_sym[(p==0)?0 : p-1];
        if (p == 0) begin
          earlier = carry_second_q;
        end else if (p == 1) begin
          earlier = carry_q;
        end else begin
          earlier = tap_sym[(p<2)?0 : p-2];
        end
        pair   = {previous, earlier};
        offset = BOUND_W'($signed(tap_y[p])) - level_q[tap_sym[p]];
        far[p] = (offset < lower_q[pair]) || (offset > upper_q[pair]);
      end
    end

  end else begin : g_pairs
    // Targets t(a, a') span 3L + 3 alpha L / 256, at most 3,060 for 9-bit L
    localparam int LEVEL_PAIRS = 16;
    localparam int PAIR_SUM_W = PRODUCT_W + 5;
    localparam int BOUND_W = Y_W + 3;

    logic signed [BOUND_W-1:0] lower_q     [LEVEL_PAIRS];
    logic signed [BOUND_W-1:0] upper_q     [LEVEL_PAIRS];
    logic                      unused_beta;

    assign unused_beta = ^beta;

    for (genvar i = 0; i < LEVEL_PAIRS; i++) begin : g_pair
      localparam int LEVEL = 2 * (i / 4) - 3;
      localparam int PREVIOUS = 2 * (i % 4) - 3;

      logic signed [PAIR_SUM_W-1:0] pair_sum;
      logic signed [   BOUND_W-1:0] target_level;

      assign pair_sum = PAIR_SUM_W'(LEVEL) * $signed(
          PAIR_SUM_W'(scale_q)
      ) * PAIR_SUM_W'(256) + PAIR_SUM_W'(PREVIOUS) * $signed(
          PAIR_SUM_W'(product)
      ) + PAIR_SUM_W'(128);
      assign target_level = BOUND_W'(pair_sum >>> 8);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          lower_q[i] <= '0;
          upper_q[i] <= '0;
        end else begin
          lower_q[i] <= target_level - $signed(BOUND_W'(limit));
          upper_q[i] <= target_level + $signed(BOUND_W'(limit));
        end
      end
    end

    always_comb begin
      for (int p = 0; p < SEQ_LOCK_POSITIONS; p++) begin
        logic        [  SYM_W-1:0] previous;
        logic        [2*SYM_W-1:0] pair;
        logic signed [BOUND_W-1:0] y_wide;
        previous = (p == 0) ? carry_q : tap_sym[(p==0)?0 : p-1];
        pair     = {tap_sym[p], previous};
        y_wide   = BOUND_W'($signed(tap_y[p]));
        far[p]   = (y_wide < lower_q[pair]) || (y_wide > upper_q[pair]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unreliable positions of the selected tap
  // ---------------------------------------------------------------------------
  // The flags of a position are registered ahead of the popcount, so the
  // count reaches the window sum one cycle later than the vector.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags_q <= '0;
      carry_q <= '0;
    end else begin
      for (int p = 0; p < SEQ_LOCK_POSITIONS; p++) begin
        flags_q[p] <= tap_valid && (!tap_rel[p] || far[p]);
      end
      if (tap_valid) begin
        carry_q <= tap_last;
      end
    end
  end

  always_comb begin
    unreliable = '0;
    for (int p = 0; p < SEQ_LOCK_POSITIONS; p++) begin
      unreliable += UNRELIABLE_W'(flags_q[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= unreliable;
    end
  end

  // ---------------------------------------------------------------------------
  // Window sum
  // ---------------------------------------------------------------------------
  // The sum saturates one bit above the threshold, which keeps the compare
  // exact for a window of any length.
  logic [SUM_W-1:0] sum_q;
  logic [  SUM_W:0] total_wide;
  logic [SUM_W-1:0] total;
  logic             count_good;

  assign total_wide = {1'b0, sum_q} + (SUM_W + 1)'(count_q);
  assign total      = total_wide[SUM_W] ? SUM_MAX : total_wide[SUM_W-1:0];
  assign count_good = total <= SUM_W'(thresh);
  assign count      = count_q;
  assign running    = total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else if (clear || window_end) begin
      sum_q <= '0;
    end else begin
      sum_q <= total;
    end
  end

  // ---------------------------------------------------------------------------
  // Drift sum
  // ---------------------------------------------------------------------------
  // The P of an update made at the edge ending this cycle belongs to the
  // window of this cycle, so it joins the sum before the compare. P comes
  // late from clock recovery, so it meets only a compare at its own width
  // against the limits less the sum. Those bounds and their range tests are
  // formed from the next sum and the next DRIFT and registered, which keeps
  // the subtraction off the path from the sum. A DRIFT write takes effect
  // one cycle later.
  localparam int DRIFT_BOUND_W = DRIFT_SUM_W + 1;
  localparam logic signed [DRIFT_BOUND_W-1:0] PROP_MAX = DRIFT_BOUND_W'((1 << (CDR_PROP_W - 1)) - 1);
  localparam logic signed [DRIFT_BOUND_W-1:0] PROP_MIN = -DRIFT_BOUND_W'(1 << (CDR_PROP_W - 1));

  typedef struct packed {
    logic signed [DRIFT_BOUND_W-1:0] high;
    logic signed [DRIFT_BOUND_W-1:0] low;
    logic                            high_all;
    logic                            high_none;
    logic                            low_all;
    logic                            low_none;
  } drift_bounds_t;

  // Limits outside the range of P decide the compare on their own
  function automatic drift_bounds_t bounds(input logic signed [DRIFT_SUM_W-1:0] bound,
                                           input logic signed [DRIFT_SUM_W-1:0] sum);
    drift_bounds_t next;
    next.high      = DRIFT_BOUND_W'(bound) - DRIFT_BOUND_W'(sum);
    next.low       = -DRIFT_BOUND_W'(bound) - DRIFT_BOUND_W'(sum);
    next.high_all  = next.high >= PROP_MAX;
    next.high_none = next.high < PROP_MIN;
    next.low_all   = next.low <= PROP_MIN;
    next.low_none  = next.low > PROP_MAX;
    return next;
  endfunction

  logic signed   [DRIFT_SUM_W-1:0] drift_sum_q;
  logic                            drift_clear_q;
  logic signed   [DRIFT_SUM_W-1:0] drift_sum;
  logic signed   [DRIFT_SUM_W-1:0] drift_total;
  logic signed   [DRIFT_SUM_W-1:0] drift_limit;
  logic signed   [ CDR_PROP_W-1:0] prop_taken;
  drift_bounds_t                   running_q;
  drift_bounds_t                   empty_q;
  drift_bounds_t                   drift_bounds;
  logic                            below_high;
  logic                            above_low;
  logic                            drift_good;

  // The clear comes late from the state logic, so it is registered alone and
  // applied after the flops of the sum and the bounds. Both forms of the
  // bounds, for an empty and for a running sum, are registered every cycle.
  assign drift_sum    = drift_clear_q ? '0 : drift_sum_q;
  assign drift_bounds = drift_clear_q ? empty_q : running_q;

  assign prop_taken  = prop_valid ? signed'(prop) : '0;
  assign drift_total = drift_sum + DRIFT_SUM_W'(prop_taken);
  assign drift_limit = signed'(DRIFT_SUM_W'(drift) << DRIFT_FRAC);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drift_clear_q <= 1'b0;
      drift_sum_q   <= '0;
      running_q     <= '0;
      empty_q       <= '0;
    end else begin
      drift_clear_q <= clear || window_end;
      drift_sum_q   <= drift_total;
      running_q     <= bounds(drift_limit, drift_total);
      empty_q       <= bounds(drift_limit, '0);
    end
  end

  assign below_high = drift_bounds.high_all ||
                      (!drift_bounds.high_none && prop_taken <= signed'(drift_bounds.high[CDR_PROP_W-1:0]));
  assign above_low  = drift_bounds.low_all ||
                      (!drift_bounds.low_none && prop_taken >= signed'(drift_bounds.low[CDR_PROP_W-1:0]));
  assign drift_good = below_high && above_low;

  assign good = count_good && drift_good;

endmodule
