// =============================================================================
// dm_adapt_target.sv : target scale, alpha and beta accumulators
// =============================================================================

module dm_adapt_target
  import dm_pkg::*;
#(
    parameter int STATES = MLSE_STATES
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              acq_start,
    input  logic                              mlse_mode,
    input  logic                              update,
    input  logic                              late_mlse,
    input  logic                              alpha_en,
    input  logic                              dither_mode,
    input  logic                              dither_rise,
    input  logic                              dither_fall,
    input  logic                              dither_ramp,
    input  logic                              beta_dither_rise,
    input  logic                              beta_dither_fall,
    input  logic                              beta_dither_ramp,
    input  logic        [     ADAPT_MU_W-1:0] mu_target,
    input  logic        [        SCALE_W-1:0] init_scale,
    input  logic        [        ALPHA_W-1:0] init_alpha,
    input  logic signed [         BETA_W-1:0] init_beta,
    input  logic                              error_pos,
    input  logic                              error_neg,
    input  logic                              target_pos,
    input  logic                              target_neg,
    input  logic                              prior_valid,
    input  logic                              prior_pos,
    input  logic                              prior_neg,
    input  logic                              second_valid,
    input  logic                              second_pos,
    input  logic                              second_neg,
    output logic        [        SCALE_W-1:0] scale,
    output logic        [        ALPHA_W-1:0] alpha,
    output logic        [SCALE_W+ALPHA_W-1:0] product,
    output logic signed [         BETA_W-1:0] beta,
    output logic signed [ SCALE_W+BETA_W-1:0] beta_product,
    output logic                              pull_up,
    output logic                              pull_down,
    output logic        [     ADAPT_MU_W-1:0] pull_shift,
    output logic                              beta_pull_up,
    output logic                              beta_pull_down,
    output logic        [     ADAPT_MU_W-1:0] beta_pull_shift
);

  // ---------------------------------------------------------------------------
  // Widths and limits
  // ---------------------------------------------------------------------------
  localparam int PRODUCT_W = SCALE_W + ALPHA_W;
  localparam int STEP_W = TARGET_FRAC + 1;
  localparam logic [TARGET_SCALE_W-1:0] SCALE_ACC_MAX = '1;
  localparam logic [TARGET_ALPHA_W-1:0] ALPHA_ACC_MAX = '1;

  typedef logic [PRODUCT_W-1:0] product_t;

  logic [TARGET_SCALE_W-1:0] scale_acc_q;
  logic [TARGET_ALPHA_W-1:0] alpha_acc_q;
  logic [     PRODUCT_W-1:0] product_q;
  logic                      mode_q;

  // ---------------------------------------------------------------------------
  // Step and loads
  // ---------------------------------------------------------------------------
  logic [    ADAPT_MU_W-1:0] shift;
  logic [        STEP_W-1:0] step;
  logic [        STEP_W-1:0] alpha_step;
  logic                      ramp_q;
  logic                      load_scale;
  logic                      first_mlse;

  // MU_TARGET above 8 acts as 8
  assign shift = (mu_target > ADAPT_MU_W'(ADAPT_TARGET_MAX)) ? ADAPT_MU_W'(ADAPT_TARGET_MAX) :
                                                               mu_target;
  assign step = STEP_W'(1) << (ADAPT_MU_W'(TARGET_FRAC) - shift);

  assign load_scale = !rst_n || acq_start;
  assign first_mlse = mlse_mode && !mode_q;

  // After rst_n the lane starts afresh, so a lane already in MLSE mode
  // reloads AA at the end of its first cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q <= 1'b0;
    end else begin
      mode_q <= mlse_mode;
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulator candidates
  // ---------------------------------------------------------------------------
  logic [  TARGET_SCALE_W:0] scale_sum;
  logic [  TARGET_ALPHA_W:0] alpha_sum;
  logic [TARGET_SCALE_W-1:0] scale_up;
  logic [TARGET_SCALE_W-1:0] scale_down;
  logic [TARGET_ALPHA_W-1:0] alpha_up;
  logic [TARGET_ALPHA_W-1:0] alpha_down;

  assign scale_sum = (TARGET_SCALE_W + 1)'(scale_acc_q) + (TARGET_SCALE_W + 1)'(step);
  assign alpha_sum = (TARGET_ALPHA_W + 1)'(alpha_acc_q) + (TARGET_ALPHA_W + 1)'(alpha_step);

  assign scale_up = scale_sum[TARGET_SCALE_W] ? SCALE_ACC_MAX : scale_sum[TARGET_SCALE_W-1:0];
  assign alpha_up = alpha_sum[TARGET_ALPHA_W] ? ALPHA_ACC_MAX : alpha_sum[TARGET_ALPHA_W-1:0];

  assign scale_down = (scale_acc_q < TARGET_SCALE_W'(step)) ? '0 :
                                                              scale_acc_q - TARGET_SCALE_W'(step);
  assign alpha_down = (alpha_acc_q < TARGET_ALPHA_W'(alpha_step)) ? '0 :
                                                                    alpha_acc_q - TARGET_ALPHA_W'(alpha_step);

  // ---------------------------------------------------------------------------
  // Directions
  // ---------------------------------------------------------------------------
  // alpha takes its step one cycle after the error signs that decide it,
  // which keeps the late signs off the product candidates.
  logic alpha_decide;
  logic alpha_moving;
  logic alpha_rise_q;
  logic alpha_fall_q;
  logic scale_rise;
  logic scale_fall;

  // alpha moves on MLSE decisions only. The late tap still carries slicer
  // decisions for about 60 cycles after the path move.
  assign alpha_decide = update && mlse_mode && !first_mlse && alpha_en && prior_valid && late_mlse &&
                        !dither_mode;
  assign alpha_moving = rst_n && mlse_mode && !first_mlse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alpha_rise_q <= 1'b0;
      alpha_fall_q <= 1'b0;
      ramp_q       <= 1'b0;
    end else begin
      alpha_rise_q <= dither_rise ||
                      (alpha_decide && ((error_pos && prior_neg) || (error_neg && prior_pos)));
      alpha_fall_q <= dither_fall ||
                      (alpha_decide && ((error_pos && prior_pos) || (error_neg && prior_neg)));
      ramp_q       <= dither_ramp;
    end
  end

  // A dither ramp moves alpha by one LSB of its integer part
  assign alpha_step = ramp_q ? STEP_W'(1 << TARGET_FRAC) : step;

  assign scale_rise = update && !load_scale &&
                      ((error_pos && target_pos) || (error_neg && target_neg));
  assign scale_fall = update && !load_scale &&
                      ((error_pos && target_neg) || (error_neg && target_pos));

  // Tap C + 1 follows a full alpha step only
  assign pull_up    = alpha_moving && alpha_rise_q && !alpha_sum[TARGET_ALPHA_W];
  assign pull_down  = alpha_moving && alpha_fall_q && (alpha_acc_q >= TARGET_ALPHA_W'(alpha_step));
  assign pull_shift = ramp_q ? ADAPT_MU_W'(TARGET_FRAC) : ADAPT_MU_W'(TARGET_FRAC) - shift;

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (load_scale) begin
      scale_acc_q <= {init_scale, {TARGET_FRAC{1'b0}}};
    end else if (scale_rise) begin
      scale_acc_q <= scale_up;
    end else if (scale_fall) begin
      scale_acc_q <= scale_down;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !mlse_mode) begin
      alpha_acc_q <= '0;
    end else if (first_mlse) begin
      alpha_acc_q <= {init_alpha, {TARGET_FRAC{1'b0}}};
    end else if (alpha_rise_q) begin
      alpha_acc_q <= alpha_up;
    end else if (alpha_fall_q) begin
      alpha_acc_q <= alpha_down;
    end
  end

  // ---------------------------------------------------------------------------
  // Product L alpha
  // ---------------------------------------------------------------------------
  // The error sign needs L alpha in the cycle after a change of L or alpha,
  // so the product is kept as a register. L and alpha move by at most one
  // per update, which gives nine candidates around a base product. The three
  // multipliers cover the loads of L, alpha, or both.
  logic [  SCALE_W-1:0] scale_now;
  logic [  ALPHA_W-1:0] alpha_now;
  logic                 scale_steps_up;
  logic                 scale_steps_down;
  logic                 alpha_steps_up;
  logic                 alpha_steps_down;
  logic [  SCALE_W-1:0] scale_base;
  logic [  ALPHA_W-1:0] alpha_base;
  logic [PRODUCT_W-1:0] init_both;
  logic [PRODUCT_W-1:0] init_scale_only;
  logic [PRODUCT_W-1:0] init_alpha_only;
  logic [PRODUCT_W-1:0] product_base;

  assign scale_now        = scale_acc_q[TARGET_SCALE_W-1-:SCALE_W];
  assign alpha_now        = alpha_acc_q[TARGET_ALPHA_W-1-:ALPHA_W];

  assign scale_steps_up   = scale_up[TARGET_SCALE_W-1-:SCALE_W] != scale_now;
  assign scale_steps_down = scale_down[TARGET_SCALE_W-1-:SCALE_W] != scale_now;
  assign alpha_steps_up   = alpha_up[TARGET_ALPHA_W-1-:ALPHA_W] != alpha_now;
  assign alpha_steps_down = alpha_down[TARGET_ALPHA_W-1-:ALPHA_W] != alpha_now;

  assign init_both        = PRODUCT_W'(init_scale) * PRODUCT_W'(init_alpha);
  assign init_scale_only  = PRODUCT_W'(init_scale) * PRODUCT_W'(alpha_now);
  assign init_alpha_only  = PRODUCT_W'(scale_now) * PRODUCT_W'(init_alpha);

  assign scale_base       = load_scale ? init_scale : scale_now;
  assign alpha_base       = first_mlse ? init_alpha : alpha_now;

  always_comb begin
    case ({
      load_scale, first_mlse
    })
      2'b11:   product_base = init_both;
      2'b10:   product_base = init_scale_only;
      2'b01:   product_base = init_alpha_only;
      default: product_base = product_q;
    endcase
  end

  // Candidate [i][j] is the product for L + i - 1 and alpha + j - 1. The
  // sums wrap at the product width, which is exact for every candidate that
  // can be chosen.
  product_t [2:0]      pulled;
  product_t [2:0]      edge_scale;
  product_t [2:0][2:0] candidate;

  for (genvar i = 0; i < 3; i++) begin : g_scale_step
    if (i == 0) begin : g_scale_down
      assign pulled[i]     = product_base - PRODUCT_W'(alpha_base);
      assign edge_scale[i] = PRODUCT_W'(scale_base) - PRODUCT_W'(1);
    end else if (i == 1) begin : g_scale_hold
      assign pulled[i]     = product_base;
      assign edge_scale[i] = PRODUCT_W'(scale_base);
    end else begin : g_scale_up
      assign pulled[i]     = product_base + PRODUCT_W'(alpha_base);
      assign edge_scale[i] = PRODUCT_W'(scale_base) + PRODUCT_W'(1);
    end

    for (genvar j = 0; j < 3; j++) begin : g_alpha_step
      if (j == 0) begin : g_alpha_down
        assign candidate[i][j] = pulled[i] - edge_scale[i];
      end else if (j == 1) begin : g_alpha_hold
        assign candidate[i][j] = pulled[i];
      end else begin : g_alpha_up
        assign candidate[i][j] = pulled[i] + edge_scale[i];
      end
    end
  end

  // Both signs of the error get their own pick from the early symbol signs
  // and the registered alpha step, and the late error sign only chooses
  // between them. The picks are AND-OR
  // terms rather than muxes, so synthesis cannot move the candidate adders
  // behind the error sign.
  function automatic product_t pick(input product_t [2:0][2:0] choices,
                                    input logic [2:0] scale_select, input logic [2:0] alpha_select);
    product_t result;
    result = '0;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) begin
        result = result | (choices[i][j] & {PRODUCT_W{scale_select[i] && alpha_select[j]}});
      end
    end
    return result;
  endfunction

  logic           scale_moves;
  logic     [2:0] scale_pos;
  logic     [2:0] scale_neg;
  logic     [2:0] alpha_way;
  product_t       chosen;

  assign scale_moves     = update && !load_scale;

  assign scale_pos[2]    = scale_moves && target_pos && scale_steps_up;
  assign scale_pos[0]    = scale_moves && target_neg && scale_steps_down;
  assign scale_pos[1]    = !scale_pos[2] && !scale_pos[0];
  assign scale_neg[2]    = scale_moves && target_neg && scale_steps_up;
  assign scale_neg[0]    = scale_moves && target_pos && scale_steps_down;
  assign scale_neg[1]    = !scale_neg[2] && !scale_neg[0];

  assign alpha_way[2] = alpha_moving && alpha_rise_q && alpha_steps_up;
  assign alpha_way[0] = alpha_moving && alpha_fall_q && alpha_steps_down;
  assign alpha_way[1] = !alpha_way[2] && !alpha_way[0];

  always_comb begin
    if (error_pos) begin
      chosen = pick(candidate, scale_pos, alpha_way);
    end else if (error_neg) begin
      chosen = pick(candidate, scale_neg, alpha_way);
    end else begin
      chosen = pick(candidate, 3'b010, alpha_way);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !mlse_mode) begin
      product_q <= '0;
    end else begin
      product_q <= chosen;
    end
  end

  // ---------------------------------------------------------------------------
  // Beta
  // ---------------------------------------------------------------------------
  logic signed [TARGET_BETA_W-1:0] beta_acc;
  logic                            beta_ramp;

  if (STATES == MLSE_WIDE_STATES) begin : g_beta
    localparam int BETA_PRODUCT_W = SCALE_W + BETA_W;
    localparam int BETA_SUM_W = TARGET_BETA_W + 1;

    typedef logic signed [TARGET_BETA_W-1:0] beta_acc_t;
    typedef logic signed [BETA_SUM_W-1:0] beta_sum_t;
    typedef logic signed [BETA_W-1:0] beta_t;

    localparam beta_acc_t BETA_ACC_MAX = {1'b0, {(TARGET_BETA_W - 1) {1'b1}}};
    localparam beta_acc_t BETA_ACC_MIN = {1'b1, {(TARGET_BETA_W - 1) {1'b0}}};

    if (BETA_PRODUCT_W != PRODUCT_W) begin : g_width_check
      $error("the beta product shares the candidate width of the alpha product");
    end

    beta_acc_t              beta_acc_q;
    logic                   beta_rise_q;
    logic                   beta_fall_q;
    logic                   beta_ramp_q;
    logic                   beta_decide;
    logic      [STEP_W-1:0] beta_step;
    beta_sum_t              beta_raised;
    beta_sum_t              beta_lowered;
    logic                   beta_over;
    logic                   beta_under;
    beta_acc_t              beta_up;
    beta_acc_t              beta_down;
    beta_t                  beta_now;

    // The step e = -s s'' is decided with the alpha step and taken one cycle
    // later, like the alpha step.
    assign beta_decide = alpha_decide && second_valid;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        beta_rise_q <= 1'b0;
        beta_fall_q <= 1'b0;
        beta_ramp_q <= 1'b0;
      end else begin
        beta_rise_q <= beta_dither_rise ||
                       (beta_decide && ((error_pos && second_neg) || (error_neg && second_pos)));
        beta_fall_q <= beta_dither_fall ||
                       (beta_decide && ((error_pos && second_pos) || (error_neg && second_neg)));
        beta_ramp_q <= beta_dither_ramp;
      end
    end

    assign beta_step    = beta_ramp_q ? STEP_W'(1 << TARGET_FRAC) : step;
    assign beta_raised  = beta_sum_t'(beta_acc_q) + beta_sum_t'(beta_step);
    assign beta_lowered = beta_sum_t'(beta_acc_q) - beta_sum_t'(beta_step);
    assign beta_over    = beta_raised > beta_sum_t'(BETA_ACC_MAX);
    assign beta_under   = beta_lowered < beta_sum_t'(BETA_ACC_MIN);
    assign beta_up      = beta_over ? BETA_ACC_MAX : beta_acc_t'(beta_raised);
    assign beta_down    = beta_under ? BETA_ACC_MIN : beta_acc_t'(beta_lowered);

    always_ff @(posedge clk) begin
      if (!rst_n || !mlse_mode) begin
        beta_acc_q <= '0;
      end else if (first_mlse) begin
        beta_acc_q <= {init_beta, {TARGET_FRAC{1'b0}}};
      end else if (beta_rise_q) begin
        beta_acc_q <= beta_up;
      end else if (beta_fall_q) begin
        beta_acc_q <= beta_down;
      end
    end

    // Tap C + 2 follows a full beta step only
    assign beta_pull_up    = alpha_moving && beta_rise_q && !beta_over;
    assign beta_pull_down  = alpha_moving && beta_fall_q && !beta_under;
    assign beta_pull_shift = beta_ramp_q ? ADAPT_MU_W'(TARGET_FRAC) : ADAPT_MU_W'(TARGET_FRAC) - shift;

    // -------------------------------------------------------------------------
    // Product L beta
    // -------------------------------------------------------------------------
    // Kept like L alpha, on the same candidate grid and with the same picks
    // of the L step. The candidates wrap at the product width, and every one
    // that can be chosen is a product of in-range values, so it reads back
    // exactly as a signed number.
    logic                beta_steps_up;
    logic                beta_steps_down;
    beta_t               beta_base;
    product_t            beta_init_both;
    product_t            beta_init_scale_only;
    product_t            beta_init_beta_only;
    product_t            beta_product_base;
    product_t [2:0]      beta_pulled;
    product_t [2:0][2:0] beta_candidate;
    logic     [2:0]      beta_way;
    product_t            beta_chosen;
    product_t            beta_product_q;

    function automatic product_t signed_product(input logic [SCALE_W-1:0] factor_scale,
                                                input beta_t factor_beta);
      logic signed [PRODUCT_W-1:0] wide_scale;
      logic signed [PRODUCT_W-1:0] wide_beta;
      wide_scale = PRODUCT_W'(factor_scale);
      wide_beta  = PRODUCT_W'(factor_beta);
      return product_t'(wide_scale * wide_beta);
    endfunction

    assign beta_now             = beta_acc_q[TARGET_BETA_W-1-:BETA_W];
    assign beta_steps_up        = beta_up[TARGET_BETA_W-1-:BETA_W] != beta_now;
    assign beta_steps_down      = beta_down[TARGET_BETA_W-1-:BETA_W] != beta_now;

    assign beta_init_both       = signed_product(init_scale, init_beta);
    assign beta_init_scale_only = signed_product(init_scale, beta_now);
    assign beta_init_beta_only  = signed_product(scale_now, init_beta);

    assign beta_base            = first_mlse ? init_beta : beta_now;

    always_comb begin
      case ({
        load_scale, first_mlse
      })
        2'b11:   beta_product_base = beta_init_both;
        2'b10:   beta_product_base = beta_init_scale_only;
        2'b01:   beta_product_base = beta_init_beta_only;
        default: beta_product_base = beta_product_q;
      endcase
    end

    for (genvar i = 0; i < 3; i++) begin : g_beta_scale_step
      if (i == 0) begin : g_scale_down
        assign beta_pulled[i] = beta_product_base - PRODUCT_W'(beta_base);
      end else if (i == 1) begin : g_scale_hold
        assign beta_pulled[i] = beta_product_base;
      end else begin : g_scale_up
        assign beta_pulled[i] = beta_product_base + PRODUCT_W'(beta_base);
      end

      for (genvar j = 0; j < 3; j++) begin : g_beta_step
        if (j == 0) begin : g_beta_down
          assign beta_candidate[i][j] = beta_pulled[i] - edge_scale[i];
        end else if (j == 1) begin : g_beta_hold
          assign beta_candidate[i][j] = beta_pulled[i];
        end else begin : g_beta_up
          assign beta_candidate[i][j] = beta_pulled[i] + edge_scale[i];
        end
      end
    end

    assign beta_way[2] = alpha_moving && beta_rise_q && beta_steps_up;
    assign beta_way[0] = alpha_moving && beta_fall_q && beta_steps_down;
    assign beta_way[1] = !beta_way[2] && !beta_way[0];

    always_comb begin
      if (error_pos) begin
        beta_chosen = pick(beta_candidate, scale_pos, beta_way);
      end else if (error_neg) begin
        beta_chosen = pick(beta_candidate, scale_neg, beta_way);
      end else begin
        beta_chosen = pick(beta_candidate, 3'b010, beta_way);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !mlse_mode) begin
        beta_product_q <= '0;
      end else begin
        beta_product_q <= beta_chosen;
      end
    end

    assign beta         = beta_now;
    assign beta_product = signed'(beta_product_q);
    assign beta_acc     = beta_acc_q;
    assign beta_ramp    = beta_ramp_q;

  end else begin : g_no_beta
    logic unused_beta;

    assign unused_beta     = ^{beta_dither_rise, beta_dither_fall, beta_dither_ramp, init_beta,
                               second_valid, second_pos, second_neg};
    assign beta            = '0;
    assign beta_product    = '0;
    assign beta_acc        = '0;
    assign beta_ramp       = 1'b0;
    assign beta_pull_up    = 1'b0;
    assign beta_pull_down  = 1'b0;
    assign beta_pull_shift = '0;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign scale   = scale_now;
  assign alpha   = alpha_now;
  assign product = product_q;

endmodule
