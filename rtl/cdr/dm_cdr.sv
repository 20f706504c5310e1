// =============================================================================
// dm_cdr.sv : Mueller-Muller clock recovery with a PI loop
// =============================================================================

module dm_cdr
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input logic              clk,
    input logic              rst_n,
    input logic              presetn,
          dm_decision_if.snk early_tap,
          dm_decision_if.snk late_tap,
          dm_target_if.unit  target,
          dm_level_if.cdr    levels,
          dm_seq_if.unit     seq,
          dm_loop_csr_if.cdr loop_csr,
          dm_phase_if.cdr    phase
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int LEVEL_W = 3;  // symbol value -3 to +3, 0 for a cleared carry
  localparam int WEIGHT_W = LEVEL_W + 1;  // difference of two symbol values
  localparam int TRIPLE_W = Y_W + 2;
  localparam int TERM_W = Y_W + 3;  // y times at most 6
  localparam int TERMS = LANES + 1;  // every position and the carried y
  localparam int REGISTER_STAGES = CDR_DET_LATENCY - 1;
  localparam int TREE_STAGES = REGISTER_STAGES - 1;
  localparam int TREE_W = TERM_W + 2 * TREE_STAGES;
  localparam int ALPHA_FRAC = 8;
  localparam int DET_W = (TREE_W > CDR_OFFSET_W ? TREE_W : CDR_OFFSET_W) + 2;
  localparam int SUM_W = DET_W + CDR_LOG2_MAX;
  localparam int WIDE_W = SUM_W + ALPHA_FRAC;
  localparam int STEP_W = (SUM_W > FREQ_W + CDR_LOG2_MAX ? SUM_W : FREQ_W + CDR_LOG2_MAX) + 1;

  localparam int FREQ_MAX = (1 << (FREQ_W - 1)) - 1;
  localparam int FREQ_MIN = -(1 << (FREQ_W - 1));
  localparam int PROP_MAX = (1 << (CDR_PROP_W - 1)) - 1;
  localparam int PROP_MIN = -(1 << (CDR_PROP_W - 1));

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [FREQ_W-1:0] freq_t;
  typedef logic signed [STEP_W-1:0] step_t;

  logic unused_level;
  assign unused_level = ^{levels.table_y, seq.rank};

  if (LANES < 3) begin : g_lanes_check
    $error("dm_cdr needs at least three positions per vector");
  end

  if ($clog2(TERMS) > 2 * TREE_STAGES) begin : g_tree_check
    $error("dm_cdr detector tree is too deep for its latency");
  end

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------
  function automatic level_t symbol_level(input logic [SYM_W-1:0] symbol);
    return level_t'({~symbol[1], symbol[0], 1'b1});
  endfunction

  // y times a weight from -6 to +6 by selecting a multiple
  function automatic term_t scaled(input logic [Y_W-1:0] y, input logic [TRIPLE_W-1:0] triple,
                                   input weight_t weight);
    term_t   single;
    term_t   multiple;
    weight_t magnitude;

    single    = TERM_W'(signed'(y));
    magnitude = weight[WEIGHT_W-1] ? -weight : weight;
    case (magnitude)
      weight_t'(1): multiple = single;
      weight_t'(2): multiple = single <<< 1;
      weight_t'(3): multiple = TERM_W'(signed'(triple));
      weight_t'(4): multiple = single <<< 2;
      weight_t'(6): multiple = TERM_W'(signed'(triple)) <<< 1;
      default:      multiple = '0;
    endcase
    return weight[WEIGHT_W-1] ? -multiple : multiple;
  endfunction

  function automatic sum_t round_shift(input sum_t value, input logic [CDR_GAIN_W-1:0] shift);
    logic signed [SUM_W:0] halved;
    halved = $signed({value, 1'b0}) >>> shift;
    return sum_t'(halved >>> 1) + sum_t'({1'b0, halved[0]});
  endfunction

  // ---------------------------------------------------------------------------
  // Tap select and carried values
  // ---------------------------------------------------------------------------
  // One carried set serves both taps, so the first late vector meets the end
  // of the last early vector.
  logic                          tap_valid;
  logic   [LANES-1:0][  Y_W-1:0] tap_y;
  logic   [LANES-1:0][SYM_W-1:0] tap_sym;
  logic   [  Y_W-1:0]            carry_y_q;
  level_t                        carry_last_q;
  level_t                        carry_before_q;

  assign tap_valid = seq.cdr_late ? late_tap.valid : early_tap.valid;
  assign tap_y     = seq.cdr_late ? late_tap.y : early_tap.y;
  assign tap_sym   = seq.cdr_late ? late_tap.sym : early_tap.sym;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_y_q      <= '0;
      carry_last_q   <= '0;
      carry_before_q <= '0;
    end else if (tap_valid) begin
      carry_y_q      <= tap_y[LANES-1];
      carry_last_q   <= symbol_level(tap_sym[LANES-1]);
      carry_before_q <= symbol_level(tap_sym[LANES-2]);
    end
  end

  // ---------------------------------------------------------------------------
  // Detector terms
  // ---------------------------------------------------------------------------
  // A and B are regrouped by sample, so every y meets one weight per sum:
  // a[p-1] - a[p+1] for A and a[p-2] - a[p] for B. The last position and the
  // carried y take the single symbol left at each end of the vector.
  level_t  [LANES+1:0]             level;
  logic    [TERMS-1:0][   Y_W-1:0] term_y;
  logic    [TERMS-1:0][TERM_W-1:0] term_a;
  logic    [TERMS-1:0][TERM_W-1:0] term_b;
  weight_t [TERMS-1:0]             weight_a;
  weight_t [TERMS-1:0]             weight_b;

  // level[i] holds a[i - 2]
  assign level[0] = carry_before_q;
  assign level[1] = carry_last_q;

  for (genvar p = 0; p < LANES; p++) begin : g_level
    assign level[p+2] = symbol_level(tap_sym[p]);
    assign term_y[p]  = tap_y[p];
  end

  assign term_y[LANES] = carry_y_q;

  for (genvar p = 0; p < LANES - 1; p++) begin : g_weight
    assign weight_a[p] = weight_t'(level[p+1]) - weight_t'(level[p+3]);
    assign weight_b[p] = weight_t'(level[p]) - weight_t'(level[p+2]);
  end

  assign weight_a[LANES-1] = weight_t'(level[LANES]);
  assign weight_b[LANES-1] = weight_t'(level[LANES-1]);
  assign weight_a[LANES]   = -weight_t'(level[2]);
  assign weight_b[LANES]   = -weight_t'(level[1]);

  for (genvar p = 0; p < TERMS; p++) begin : g_term
    logic [TRIPLE_W-1:0] triple;

    assign triple    = TRIPLE_W'(signed'(term_y[p])) + (TRIPLE_W'(signed'(term_y[p])) <<< 1);
    assign term_a[p] = scaled(term_y[p], triple, weight_a[p]);
    assign term_b[p] = scaled(term_y[p], triple, weight_b[p]);
  end

  // ---------------------------------------------------------------------------
  // Detector pipeline
  // ---------------------------------------------------------------------------
  // live marks a stage filled since rst_n. The sums themselves are not reset.
  logic [          TERMS-1:0][      TERM_W-1:0] term_a_q;
  logic [          TERMS-1:0][      TERM_W-1:0] term_b_q;
  logic [REGISTER_STAGES-1:0]                   live_q;
  logic [REGISTER_STAGES-1:0]                   valid_q;
  logic [REGISTER_STAGES-1:0][     ALPHA_W-1:0] alpha_q;
  logic [REGISTER_STAGES-1:0][CDR_OFFSET_W-1:0] offset_q;
  logic [         TREE_W-1:0]                   sum_a;
  logic [         TREE_W-1:0]                   sum_b;

  always_ff @(posedge clk) begin
    term_a_q <= term_a;
    term_b_q <= term_b;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q  <= '0;
      valid_q <= '0;
    end else begin
      live_q  <= {live_q[REGISTER_STAGES-2:0], !seq.cdr_hold};
      valid_q <= {valid_q[REGISTER_STAGES-2:0], tap_valid && !seq.cdr_hold};
    end
  end

  always_ff @(posedge clk) begin
    alpha_q  <= {alpha_q[REGISTER_STAGES-2:0], target.alpha};
    offset_q <= {offset_q[REGISTER_STAGES-2:0], loop_csr.cdr_cfg.offset};
  end

  dm_cdr_tree #(
      .TERMS (TERMS),
      .IN_W  (TERM_W),
      .STAGES(TREE_STAGES)
  ) u_tree_a (
      .clk  (clk),
      .terms(term_a_q),
      .sum  (sum_a)
  );

  dm_cdr_tree #(
      .TERMS (TERMS),
      .IN_W  (TERM_W),
      .STAGES(TREE_STAGES)
  ) u_tree_b (
      .clk  (clk),
      .terms(term_b_q),
      .sum  (sum_b)
  );

  // ---------------------------------------------------------------------------
  // Update counter
  // ---------------------------------------------------------------------------
  logic [CDR_UCOUNT_W-1:0] update_count_q;
  logic [  CDR_LOG2_W-1:0] update_log2;
  logic [  CDR_STEP_W-1:0] max_step;
  logic [CDR_UCOUNT_W-1:0] update_mask;
  logic                    update_edge;

  // UPDATE_LOG2 and MAX_STEP are taken one cycle ahead, so the update edge
  // and the detector sum decode from flops rather than from the register file.
  // Settings above 4 act as 4, the reach of the counter.
  always_ff @(posedge clk) begin
    update_log2 <= loop_csr.cdr_cfg.update_log2 > CDR_LOG2_W'(CDR_LOG2_MAX) ?
        CDR_LOG2_W'(CDR_LOG2_MAX) : loop_csr.cdr_cfg.update_log2;
    max_step    <= loop_csr.cdr_cfg.max_step;
  end

  assign update_mask = CDR_UCOUNT_W'((1 << update_log2) - 1);
  assign update_edge = (update_count_q & update_mask) == update_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_count_q <= '0;
    end else begin
      update_count_q <= update_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Detector sum
  // ---------------------------------------------------------------------------
  // sum_q already holds det(c - 6) of the current cycle c, so the loop reads S
  // from a register. The rounding of alpha * B is folded into one wide sum:
  // adding 256 times the integer part leaves the floor of the quotient exact.
  sum_t                     sum_q;
  sum_t                     sum_base;
  logic signed [WIDE_W-1:0] detector_a;
  logic signed [WIDE_W-1:0] product;
  logic signed [WIDE_W-1:0] offset;
  logic signed [WIDE_W-1:0] sum_wide;

  assign sum_base = update_edge ? '0 : sum_q;
  assign detector_a = valid_q[REGISTER_STAGES-1] ? WIDE_W'(signed'(sum_a)) : '0;
  assign product    = valid_q[REGISTER_STAGES-1] ?
      WIDE_W'(signed'({1'b0, alpha_q[REGISTER_STAGES-1]})) * WIDE_W'(signed'(sum_b)) : '0;
  assign offset = live_q[REGISTER_STAGES-1] ? WIDE_W'(signed'(offset_q[REGISTER_STAGES-1])) : '0;
  assign sum_wide   = ((WIDE_W'(sum_base) + detector_a + offset) <<< ALPHA_FRAC) + product +
      WIDE_W'(1 << (ALPHA_FRAC - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else begin
      sum_q <= sum_t'(sum_wide >>> ALPHA_FRAC);
    end
  end

  // ---------------------------------------------------------------------------
  // Loop filter, update edge
  // ---------------------------------------------------------------------------
  // The update is spread over two edges. The update edge decides the update
  // and registers every term that depends on S and the settings, and the write
  // edge one cycle later adds F and writes F and PH. A single-edge update
  // misses 2.08 ns by the margin layout needs.
  logic        [CDR_GAIN_W-1:0] kp;
  logic        [CDR_GAIN_W-1:0] ki;
  sum_t                         proportional;
  sum_t                         integral;
  step_t                        step_limit;
  step_t                        step_prop;
  step_t                        integral_scaled;
  step_t                        top_scaled;
  step_t                        bottom_scaled;
  logic                         prop_high;
  logic                         prop_low;
  logic        [CDR_PROP_W-1:0] prop_limited;

  function automatic logic [PHASE_W-1:0] clamp_step(
      input logic [PHASE_W-1:0] raw, input step_t above, input step_t below,
      input logic [PHASE_W-1:0] limit_high, input logic [PHASE_W-1:0] limit_low);
    if (!above[STEP_W-1] && above != '0) begin
      return limit_high;
    end
    if (below[STEP_W-1]) begin
      return limit_low;
    end
    return raw;
  endfunction

  // The gains are picked one cycle ahead so the shifters decode from flops
  always_ff @(posedge clk) begin
    kp <= seq.track_gains ? loop_csr.cdr_cfg.kp_trk : loop_csr.cdr_cfg.kp_acq;
    ki <= seq.track_gains ? loop_csr.cdr_cfg.ki_trk : loop_csr.cdr_cfg.ki_acq;
  end

  assign proportional    = round_shift(sum_q, kp);
  assign integral        = round_shift(sum_q, ki);
  assign step_limit      = STEP_W'({max_step, PHASE_FRAC'(0)});
  assign step_prop       = STEP_W'(proportional);
  assign integral_scaled = STEP_W'(integral) <<< update_log2;
  assign top_scaled      = STEP_W'(FREQ_MAX) <<< update_log2;
  assign bottom_scaled   = STEP_W'(FREQ_MIN) <<< update_log2;

  // Saturate when the bits above the result disagree with its sign
  assign prop_high = !proportional[SUM_W-1] && |proportional[SUM_W-2:CDR_PROP_W-1];
  assign prop_low  = proportional[SUM_W-1] && !(&proportional[SUM_W-2:CDR_PROP_W-1]);

  always_comb begin
    if (prop_high) begin
      prop_limited = CDR_PROP_W'(PROP_MAX);
    end else if (prop_low) begin
      prop_limited = CDR_PROP_W'(PROP_MIN);
    end else begin
      prop_limited = CDR_PROP_W'(proportional);
    end
  end

  // Pending update
  // The step for F + I at either rail of F is complete here. The free step
  // keeps N F for the write edge, so its clamp tests are registered as
  // P + N I shifted by each limit. Every sum is written out in full, so each
  // maps to one carry-save tree.
  logic                    update;
  logic                    pending_q;
  sum_t                    integral_q;
  step_t                   free_q;
  step_t                   free_above_q;
  step_t                   free_below_q;
  logic [     PHASE_W-1:0] step_top_q;
  logic [     PHASE_W-1:0] step_bottom_q;
  logic [     PHASE_W-1:0] limit_high_q;
  logic [     PHASE_W-1:0] limit_low_q;
  logic [  CDR_LOG2_W-1:0] log2_q;
  logic [  CDR_PROP_W-1:0] prop_q;

  assign update = update_edge && seq.cdr_run && !loop_csr.cdr_cfg.freeze && !seq.freq_preset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= update;
    end
  end

  always_ff @(posedge clk) begin
    if (update_edge) begin
      integral_q    <= integral;
      free_q        <= step_prop + integral_scaled;
      free_above_q  <= step_prop - step_limit + integral_scaled;
      free_below_q  <= step_prop + step_limit + integral_scaled;
      step_top_q    <= clamp_step(
          PHASE_W'(step_prop + top_scaled),
          step_prop - step_limit + top_scaled,
          step_prop + step_limit + top_scaled,
          PHASE_W'(step_limit),
          PHASE_W'(-step_limit)
      );
      step_bottom_q <= clamp_step(
          PHASE_W'(step_prop + bottom_scaled),
          step_prop - step_limit + bottom_scaled,
          step_prop + step_limit + bottom_scaled,
          PHASE_W'(step_limit),
          PHASE_W'(-step_limit)
      );
      limit_high_q  <= PHASE_W'(step_limit);
      limit_low_q   <= PHASE_W'(-step_limit);
      log2_q        <= update_log2;
      prop_q        <= prop_limited;
    end
  end

  // ---------------------------------------------------------------------------
  // Loop filter, write edge
  // ---------------------------------------------------------------------------
  freq_t                        freq_q;
  logic signed [       SUM_W:0] freq_sum;
  logic                         freq_high;
  logic                         freq_low;
  freq_t                        freq_next;
  step_t                        freq_scaled;
  logic        [ PHASE_W-1:0]   step_free;
  logic        [ PHASE_W-1:0]   step;

  assign freq_sum = (SUM_W + 1)'(signed'(freq_q)) + (SUM_W + 1)'(integral_q);

  // Saturate when the bits above F disagree with its sign
  assign freq_high = !freq_sum[SUM_W] && |freq_sum[SUM_W-1:FREQ_W-1];
  assign freq_low  = freq_sum[SUM_W] && !(&freq_sum[SUM_W-1:FREQ_W-1]);

  always_comb begin
    if (freq_high) begin
      freq_next = freq_t'(FREQ_MAX);
    end else if (freq_low) begin
      freq_next = freq_t'(FREQ_MIN);
    end else begin
      freq_next = freq_t'(freq_sum);
    end
  end

  assign freq_scaled = STEP_W'(freq_q) <<< log2_q;
  assign step_free = clamp_step(
      PHASE_W'(free_q + freq_scaled),
      free_above_q + freq_scaled,
      free_below_q + freq_scaled,
      limit_high_q,
      limit_low_q
  );

  always_comb begin
    if (freq_high) begin
      step = step_top_q;
    end else if (freq_low) begin
      step = step_bottom_q;
    end else begin
      step = step_free;
    end
  end

  // ---------------------------------------------------------------------------
  // Frequency and phase
  // ---------------------------------------------------------------------------
  // A clear or a preset of F in the write cycle wins over the write of F,
  // and PH still takes the step formed from F before it.
  logic               freq_clear;
  logic               write;
  logic [PHASE_W-1:0] phase_q;

  assign freq_clear = !rst_n || !seq.active || seq.acq_start;
  assign write      = rst_n && pending_q;

  always_ff @(posedge clk) begin
    if (freq_clear) begin
      freq_q <= '0;
    end else if (seq.freq_preset) begin
      freq_q <= seq.freq_bin;
    end else if (write) begin
      freq_q <= freq_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!presetn) begin
      phase_q <= '0;
    end else if (!seq.active) begin
      phase_q <= {loop_csr.pi_manual, PHASE_FRAC'(0)};
    end else if (write) begin
      phase_q <= phase_q + step;
    end
  end

  // ---------------------------------------------------------------------------
  // Proportional term toward the lock test
  // ---------------------------------------------------------------------------
  assign phase.prop_valid = pending_q;
  assign phase.prop       = prop_q;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign loop_csr.cdr_freq  = freq_q;
  assign loop_csr.cdr_phase = phase_q;
  assign phase.enable       = loop_csr.seq_cfg.auto_en;
  assign phase.code         = phase_q[PHASE_W-1:PHASE_FRAC];

endmodule
