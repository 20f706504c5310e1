// =============================================================================
// dm_adapt_taps.sv : tap accumulators, cursor and shadow word
// =============================================================================

module dm_adapt_taps
  import dm_pkg::*;
#(
    parameter int STATES = MLSE_STATES
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     reload,
    input  coef_set_t                                active,
    input  logic                                     update,
    input  logic                                     error_pos,
    input  logic                                     error_neg,
    input  logic      [ADAPT_MU_W-1:0]               mu,
    input  logic                                     pull_up,
    input  logic                                     pull_down,
    input  logic      [ADAPT_MU_W-1:0]               pull_shift,
    input  logic                                     beta_pull_up,
    input  logic                                     beta_pull_down,
    input  logic      [ADAPT_MU_W-1:0]               beta_pull_shift,
    input  logic      [      TAPS-1:0][SAMPLE_W-1:0] window,
    input  logic      [  CURSOR_W-1:0]               index,
    output logic      [  CURSOR_W-1:0]               cursor,
    output logic      [    COEF_W-1:0]               word
);

  // ---------------------------------------------------------------------------
  // Widths and limits
  // ---------------------------------------------------------------------------
  localparam int STEP_W = SAMPLE_W + ADAPT_FRAC;
  localparam int SUM_W = ADAPT_ACC_W + 1;
  localparam int ROUND_W = SUM_W - ADAPT_FRAC;
  localparam int PULL_W = COEF_W + TARGET_FRAC + 1;
  localparam int COEF_MAX = (1 << (COEF_W - 1)) - 1;
  localparam int COEF_MIN = -(1 << (COEF_W - 1));

  typedef logic signed [ADAPT_ACC_W-1:0] acc_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [STEP_W-1:0] step_t;
  typedef logic signed [PULL_W-1:0] pull_t;

  localparam acc_t ACC_MAX = {1'b0, {(ADAPT_ACC_W - 1) {1'b1}}};
  localparam acc_t ACC_MIN = {1'b1, {(ADAPT_ACC_W - 1) {1'b0}}};

  function automatic acc_t saturate_acc(input sum_t value);
    if (value > sum_t'(ACC_MAX)) begin
      return ACC_MAX;
    end
    if (value < sum_t'(ACC_MIN)) begin
      return ACC_MIN;
    end
    return acc_t'(value);
  endfunction

  acc_t [    TAPS-1:0]               acc_q;
  acc_t [    TAPS-1:0]               acc_now;
  logic [CURSOR_W-1:0]               cursor_q;

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  logic [ADAPT_MU_W:0]               shift;
  logic [ADAPT_MU_W:0]               shift_q;
  logic [    TAPS-1:0][SAMPLE_W-1:0] window_q;

  assign shift = (ADAPT_MU_W + 1)'(ADAPT_FRAC) - (ADAPT_MU_W + 1)'(mu);

  always_ff @(posedge clk) begin
    shift_q  <= shift;
    window_q <= window;
  end

  // ---------------------------------------------------------------------------
  // Tap C + 1
  // ---------------------------------------------------------------------------
  // Tap C + 1 takes its own step and the pull of an alpha step one edge late
  // and from registers, so the pull puts no adder behind the late error sign
  // or the target step. The main tap is held, so its register copy is exact
  // whenever a pull comes.
  logic signed [  COEF_W-1:0] main_q;
  pull_t                      pull_size;
  pull_t                      pull_q;
  step_t                      tied_step_q;
  logic                       tied_pos_q;
  logic                       tied_neg_q;
  logic        [CURSOR_W-1:0] tied_index;
  sum_t                       tied_base;
  acc_t                       tied_next;

  assign tied_index = cursor_q + 1'b1;
  assign pull_size  = PULL_W'(main_q) <<< pull_shift;

  always_ff @(posedge clk) begin
    main_q      <= acc_q[cursor_q][ADAPT_ACC_W-1-:COEF_W];
    tied_step_q <= STEP_W'(signed'(window[tied_index])) <<< shift;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pull_q     <= '0;
      tied_pos_q <= 1'b0;
      tied_neg_q <= 1'b0;
    end else begin
      pull_q     <= pull_up ? pull_size : (pull_down ? -pull_size : '0);
      tied_pos_q <= update && error_pos;
      tied_neg_q <= update && error_neg;
    end
  end

  assign tied_base = SUM_W'(signed'(acc_q[tied_index])) + SUM_W'(pull_q);

  always_comb begin
    if (tied_pos_q) begin
      tied_next = saturate_acc(tied_base - SUM_W'(tied_step_q));
    end else if (tied_neg_q) begin
      tied_next = saturate_acc(tied_base + SUM_W'(tied_step_q));
    end else begin
      tied_next = saturate_acc(tied_base);
    end
  end

  // ---------------------------------------------------------------------------
  // Tap C + 2
  // ---------------------------------------------------------------------------
  // In the eight-state build tap C + 2 follows the beta steps as tap C + 1
  // follows the alpha steps, with its own update one edge late.
  acc_t second_next;

  if (STATES == MLSE_WIDE_STATES) begin : g_second
    logic [CURSOR_W-1:0] second_index;
    pull_t beta_pull_size;
    pull_t beta_pull_q;
    step_t second_step_q;
    sum_t second_base;

    assign second_index   = cursor_q + CURSOR_W'(2);
    assign beta_pull_size = PULL_W'(main_q) <<< beta_pull_shift;

    always_ff @(posedge clk) begin
      second_step_q <= STEP_W'(signed'(window[second_index])) <<< shift;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beta_pull_q <= '0;
      end else begin
        beta_pull_q <= beta_pull_up ? beta_pull_size : (beta_pull_down ? -beta_pull_size : '0);
      end
    end

    assign second_base = SUM_W'(signed'(acc_q[second_index])) + SUM_W'(beta_pull_q);

    always_comb begin
      if (tied_pos_q) begin
        second_next = saturate_acc(second_base - SUM_W'(second_step_q));
      end else if (tied_neg_q) begin
        second_next = saturate_acc(second_base + SUM_W'(second_step_q));
      end else begin
        second_next = saturate_acc(second_base);
      end
    end
  end else begin : g_no_second
    logic unused_beta_pull;

    assign unused_beta_pull = ^{beta_pull_up, beta_pull_down, beta_pull_shift};
    assign second_next      = '0;
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  // The step of an update is added one edge late, from the registered error
  // sign, window and shift, so the late error sign drives two flops instead
  // of every accumulator. The shadow word reads acc_now, which adds the
  // pending step back. The held and tied taps never take this step, so
  // their readers keep acc_q. An update never comes in the cycle of a
  // reload, so a reload drops no step.
  // The reload also runs through rst_n, so the accumulators hold the active
  // set from the first cycle after it.
  for (genvar k = 0; k < TAPS; k++) begin : g_tap
    logic  held;
    logic  tied;
    logic  second;
    logic  moves;
    step_t step;
    sum_t  raised;
    sum_t  lowered;

    // Tap k is the first precursor when the cursor is k + 1
    if (k + 1 < TAPS) begin : g_inner
      assign held = (cursor_q == CURSOR_W'(k)) || (cursor_q == CURSOR_W'(k + 1));
    end else begin : g_last
      assign held = (cursor_q == CURSOR_W'(k));
    end

    if (k > 0) begin : g_follower
      assign tied = cursor_q == CURSOR_W'(k - 1);
    end else begin : g_first
      assign tied = 1'b0;
    end

    if (STATES == MLSE_WIDE_STATES && k > 1) begin : g_second_follower
      assign second = cursor_q == CURSOR_W'(k - 2);
    end else begin : g_not_second
      assign second = 1'b0;
    end

    assign moves   = !held && !tied && !second;
    assign step    = STEP_W'(signed'(window_q[k])) <<< shift_q;
    assign raised  = SUM_W'(signed'(acc_q[k])) + SUM_W'(step);
    assign lowered = SUM_W'(signed'(acc_q[k])) - SUM_W'(step);

    always_comb begin
      if (moves && tied_pos_q) begin
        acc_now[k] = saturate_acc(lowered);
      end else if (moves && tied_neg_q) begin
        acc_now[k] = saturate_acc(raised);
      end else begin
        acc_now[k] = acc_q[k];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || reload) begin
        acc_q[k] <= {active.coef[k], {ADAPT_FRAC{1'b0}}};
      end else if (tied) begin
        acc_q[k] <= tied_next;
      end else if (second) begin
        acc_q[k] <= second_next;
      end else begin
        acc_q[k] <= acc_now[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || reload) begin
      cursor_q <= active.cursor;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow word
  // ---------------------------------------------------------------------------
  logic signed [ROUND_W-1:0] rounded;

  assign rounded = ROUND_W'((SUM_W'(signed'(acc_now[index])) + SUM_W'(1 << (ADAPT_FRAC - 1))) >>>
                           ADAPT_FRAC);

  always_comb begin
    if (rounded > ROUND_W'(COEF_MAX)) begin
      word = COEF_W'(COEF_MAX);
    end else if (rounded < ROUND_W'(COEF_MIN)) begin
      word = COEF_W'(COEF_MIN);
    end else begin
      word = COEF_W'(rounded);
    end
  end

  assign cursor = cursor_q;

endmodule
