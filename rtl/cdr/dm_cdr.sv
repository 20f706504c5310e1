// =============================================================================
// dm_cdr.sv : level-table Mueller-Muller clock recovery with a PI loop
// =============================================================================

module dm_cdr
  import dm_pkg::*;
#(
    parameter int LANES  = LANE_WIDTH_DEFAULT,
    parameter int STATES = MLSE_STATES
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
  localparam int ENTRIES = mlse_entries(STATES);
  localparam bit WIDE = STATES == MLSE_WIDE_STATES;
  localparam int EXPECT_W = SCALE_W + 3;  // signed, up to 3 L
  localparam int DIFF_W = EXPECT_W + 1;
  localparam int MULTIPLE_W = DIFF_W + 1;  // twice the difference
  localparam int DIGITS = Y_W / 2;  // radix-4 Booth digits of y
  localparam int TERMS = LANES + 1;  // every position and the carried y
  localparam int ROWS = (DIGITS + 1) * TERMS;
  localparam int PRODUCT_W = Y_W + DIFF_W - 1;
  localparam int TREE_W = MULTIPLE_W + Y_W - 1 + $clog2(TERMS);
  localparam int TREE_STAGES = CDR_DET_LATENCY - 3;
  localparam int QUOTIENT_W = PRODUCT_W + $clog2(TERMS) - CDR_DET_SHIFT;
  localparam int DET_W = (QUOTIENT_W > CDR_OFFSET_W ? QUOTIENT_W : CDR_OFFSET_W) + 1;
  localparam int SUM_W = DET_W + CDR_LOG2_MAX;
  localparam int STEP_W = (SUM_W > FREQ_W + CDR_LOG2_MAX ? SUM_W : FREQ_W + CDR_LOG2_MAX) + 1;

  // Every partial product row is stored with its sign bit inverted, which adds
  // 2**(MULTIPLE_W-1) at its weight. BIAS is the sum of those offsets over all
  // rows, in units of the detector LSB.
  localparam longint ROW_OFFSETS = ((64'sd1 << (2 * DIGITS)) - 1) / 3;
  localparam longint BIAS = (TERMS * ROW_OFFSETS) << (MULTIPLE_W - 1 - CDR_DET_SHIFT);

  localparam int FREQ_MAX = (1 << (FREQ_W - 1)) - 1;
  localparam int FREQ_MIN = -(1 << (FREQ_W - 1));
  localparam int PROP_MAX = (1 << (CDR_PROP_W - 1)) - 1;
  localparam int PROP_MIN = -(1 << (CDR_PROP_W - 1));

  typedef logic signed [EXPECT_W-1:0] expect_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [MULTIPLE_W-1:0] multiple_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [FREQ_W-1:0] freq_t;
  typedef logic signed [STEP_W-1:0] step_t;

  if (LANES < 3) begin : g_lanes_check
    $error("dm_cdr needs at least three positions per vector");
  end

  if (STATES != MLSE_STATES && STATES != MLSE_WIDE_STATES) begin : g_states_check
    $error("STATES must be 4 or 8");
  end

  if (EXPECT_W < Y_W || Y_W % 2 != 0) begin : g_width_check
    $error("dm_cdr expects an even y width no wider than the expected values");
  end

  if (TREE_STAGES < 1 || MULTIPLE_W - 1 < CDR_DET_SHIFT) begin : g_latency_check
    $error("dm_cdr detector latency or shift is too small for its pipeline");
  end

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------
  function automatic sum_t round_shift(input sum_t value, input logic [CDR_GAIN_W-1:0] shift);
    logic signed [SUM_W:0] halved;
    halved = $signed({value, 1'b0}) >>> shift;
    return sum_t'(halved >>> 1) + sum_t'({1'b0, halved[0]});
  endfunction

  // ---------------------------------------------------------------------------
  // Input stage
  // ---------------------------------------------------------------------------
  // The expected value table is indexed like the level table on both taps,
  // by 4 a[p] + a[p-1] or by 16 a[p] + 4 a[p-1] + a[p-2]. On the early tap
  // only the current symbol matters and the entry is L level(a).
  logic                              tap_valid;
  logic    [   LANES-1:0][  Y_W-1:0] tap_y;
  logic    [   LANES-1:0][SYM_W-1:0] tap_sym;
  logic    [EXPECT_W-1:0]            scale;
  logic    [EXPECT_W-1:0]            scale_triple;
  expect_t [ ENTRIES-1:0]            expect_table;
  logic                              input_valid_q;
  logic    [   LANES-1:0][  Y_W-1:0] input_y_q;
  logic    [   LANES-1:0][SYM_W-1:0] input_sym_q;
  expect_t [ ENTRIES-1:0]            expect_q;

  assign tap_valid    = seq.cdr_late ? late_tap.valid : early_tap.valid;
  assign tap_y        = seq.cdr_late ? late_tap.y : early_tap.y;
  assign tap_sym      = seq.cdr_late ? late_tap.sym : early_tap.sym;
  assign scale        = EXPECT_W'(target.scale);
  assign scale_triple = scale + (scale << 1);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_expect
    localparam sym_t CURRENT = sym_t'(e / (ENTRIES / 4));

    if (CURRENT == SYM_M3) begin : g_minus_three
      assign expect_table[e] = seq.cdr_late ? EXPECT_W'(signed'(levels.table_y[e])) : -scale_triple;
    end else if (CURRENT == SYM_M1) begin : g_minus_one
      assign expect_table[e] = seq.cdr_late ? EXPECT_W'(signed'(levels.table_y[e])) : -scale;
    end else if (CURRENT == SYM_P1) begin : g_plus_one
      assign expect_table[e] = seq.cdr_late ? EXPECT_W'(signed'(levels.table_y[e])) : scale;
    end else begin : g_plus_three
      assign expect_table[e] = seq.cdr_late ? EXPECT_W'(signed'(levels.table_y[e])) : scale_triple;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      input_valid_q <= 1'b0;
    end else begin
      input_valid_q <= tap_valid;
    end
  end

  always_ff @(posedge clk) begin
    input_y_q   <= tap_y;
    input_sym_q <= tap_sym;
    expect_q    <= expect_table;
  end

  // ---------------------------------------------------------------------------
  // Expected values and differences
  // ---------------------------------------------------------------------------
  // One carried set serves both taps, so the first late vector meets the end
  // of the last early vector. The carried d keeps the table of its own vector.
  expect_t [LANES-1:0]          expect_value;
  expect_t [TERMS-1:0]          left;
  expect_t [TERMS-1:0]          right;
  logic    [  Y_W-1:0]          carry_y_q;
  sym_t                         carry_sym_q;
  sym_t                         carry_sym_before;
  expect_t                      carry_expect_q;
  logic    [TERMS-1:0][Y_W-1:0] term_y_q;
  diff_t   [TERMS-1:0]          term_diff_q;

  for (genvar p = 0; p < LANES; p++) begin : g_lookup
    sym_t previous;

    if (p == 0) begin : g_carried
      assign previous = carry_sym_q;
    end else begin : g_vector
      assign previous = input_sym_q[p-1];
    end

    if (WIDE) begin : g_three_symbols
      sym_t earlier;

      if (p == 0) begin : g_carried_second
        assign earlier = carry_sym_before;
      end else if (p == 1) begin : g_carried_last
        assign earlier = carry_sym_q;
      end else begin : g_vector_second
        assign earlier = input_sym_q[p-2];
      end

      assign expect_value[p] = expect_q[{input_sym_q[p], previous, earlier}];
    end else begin : g_two_symbols
      assign expect_value[p] = expect_q[{input_sym_q[p], previous}];
    end
  end

  // Regrouped by sample, y[p] meets d[p-1] - d[p+1]. The last position and
  // the carried y take the single expected value left at each end.
  assign left[0]        = carry_expect_q;
  assign left[TERMS-1]  = '0;
  assign right[LANES-1] = '0;
  assign right[TERMS-1] = expect_value[0];

  for (genvar p = 1; p < LANES; p++) begin : g_left
    assign left[p] = expect_value[p-1];
  end

  for (genvar p = 0; p < LANES - 1; p++) begin : g_right
    assign right[p] = expect_value[p+1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_y_q      <= '0;
      carry_sym_q    <= '0;
      carry_expect_q <= '0;
    end else if (input_valid_q) begin
      carry_y_q      <= input_y_q[LANES-1];
      carry_sym_q    <= input_sym_q[LANES-1];
      carry_expect_q <= expect_value[LANES-1];
    end
  end

  // Second last symbol for a[-2] of the next vector
  if (WIDE) begin : g_carry_second
    sym_t carry_sym_before_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        carry_sym_before_q <= '0;
      end else if (input_valid_q) begin
        carry_sym_before_q <= input_sym_q[LANES-2];
      end
    end

    assign carry_sym_before = carry_sym_before_q;
  end else begin : g_carry_last_only
    assign carry_sym_before = '0;
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < TERMS; j++) begin
      term_diff_q[j] <= DIFF_W'(left[j]) - DIFF_W'(right[j]);
    end
    term_y_q <= {carry_y_q, input_y_q};
  end

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  // Radix-4 Booth digits of y select 0, 1 or 2 times the difference. A
  // negative digit takes the complement and adds its 1 in a separate row.
  logic [ROWS-1:0][TREE_W-1:0] rows;

  for (genvar j = 0; j < TERMS; j++) begin : g_term
    logic      [     Y_W:0] extended;
    logic      [DIGITS-1:0] negative;
    logic      [TREE_W-1:0] corrections;
    multiple_t              single;

    assign extended = {term_y_q[j], 1'b0};
    assign single   = MULTIPLE_W'(term_diff_q[j]);

    for (genvar i = 0; i < DIGITS; i++) begin : g_digit
      logic      [2:0] triplet;
      logic            one;
      logic            two;
      multiple_t       multiple;
      multiple_t       row;

      assign triplet         = extended[2*i+:3];
      assign one             = triplet[1] ^ triplet[0];
      assign two             = (triplet == 3'b011) || (triplet == 3'b100);
      assign negative[i]     = triplet[2];
      assign multiple        = one ? single : (two ? single <<< 1 : '0);
      assign row             = negative[i] ? ~multiple : multiple;

      assign rows[i*TERMS+j] = TREE_W'({~row[MULTIPLE_W-1], row[MULTIPLE_W-2:0]}) << (2 * i);
    end

    for (genvar b = 0; b < TREE_W; b++) begin : g_correction
      if (b % 2 == 0 && b / 2 < DIGITS) begin : g_digit_bit
        assign corrections[b] = negative[b/2];
      end else begin : g_zero
        assign corrections[b] = 1'b0;
      end
    end

    assign rows[DIGITS*TERMS+j] = corrections;
  end

  // ---------------------------------------------------------------------------
  // Detector pipeline
  // ---------------------------------------------------------------------------
  // live marks a stage filled since rst_n outside the hold, valid one that
  // also holds a vector. The data registers are not reset.
  localparam int FLAG_STAGES = CDR_DET_LATENCY - 1;

  logic [FLAG_STAGES-1:0]                   live_q;
  logic [FLAG_STAGES-1:0]                   valid_q;
  logic [FLAG_STAGES-1:0][CDR_OFFSET_W-1:0] offset_q;
  logic [            1:0][      TREE_W-1:0] tree_sum;
  sum_t                                     extra_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q  <= '0;
      valid_q <= '0;
    end else begin
      live_q  <= {live_q[FLAG_STAGES-2:0], !seq.cdr_hold};
      valid_q <= {valid_q[FLAG_STAGES-2:0], tap_valid && !seq.cdr_hold};
    end
  end

  always_ff @(posedge clk) begin
    offset_q <= {offset_q[FLAG_STAGES-2:0], loop_csr.cdr_cfg.offset};
  end

  dm_cdr_tree #(
      .ROWS  (ROWS),
      .WIDTH (TREE_W),
      .STAGES(TREE_STAGES)
  ) u_tree (
      .clk (clk),
      .rows(rows),
      .sum (tree_sum)
  );

  // Offset and row bias joined one stage ahead of the sum. The register is
  // reset with the flags, so nothing from before rst_n reaches the sum.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      extra_q <= '0;
    end else begin
      extra_q <= (live_q[FLAG_STAGES-2] ? sum_t'(signed'(offset_q[FLAG_STAGES-2])) : '0) -
          (valid_q[FLAG_STAGES-2] ? sum_t'(BIAS) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Update counter
  // ---------------------------------------------------------------------------
  logic [   CDR_UCOUNT_W-1:0] update_count_q;
  logic [     CDR_LOG2_W-1:0] update_log2;
  logic [     CDR_STEP_W-1:0] max_step;
  logic [SEQ_RANK_STEP_W-1:0] rank_step;
  logic [   CDR_UCOUNT_W-1:0] update_mask;
  logic                       update_edge;

  // UPDATE_LOG2, MAX_STEP and the ranking step are taken one cycle ahead, so
  // the update edge and the detector sum decode from flops rather than from
  // the register file. Settings above 4 act as 4, the reach of the counter.
  always_ff @(posedge clk) begin
    update_log2 <= loop_csr.cdr_cfg.update_log2 > CDR_LOG2_W'(CDR_LOG2_MAX) ?
        CDR_LOG2_W'(CDR_LOG2_MAX) : loop_csr.cdr_cfg.update_log2;
    max_step    <= loop_csr.cdr_cfg.max_step;
    rank_step   <= loop_csr.seq_cfg.rank_step;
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
  // from a register. The two tree rows are shifted apart and the carry of
  // their low bits with the rounding half is added back, which gives the
  // rounded quotient without a carry-propagate add ahead of the sum.
  localparam int LOW_W = CDR_DET_SHIFT + 1;

  sum_t             sum_q;
  sum_t             sum_base;
  sum_t             detector;
  logic [LOW_W-1:0] low_sum;

  assign sum_base = update_edge ? '0 : sum_q;
  assign low_sum  = LOW_W'(tree_sum[0][CDR_DET_SHIFT-1:0]) +
      LOW_W'(tree_sum[1][CDR_DET_SHIFT-1:0]) + LOW_W'(1 << (CDR_DET_SHIFT - 1));
  assign detector = valid_q[FLAG_STAGES-1] ?
      sum_t'(tree_sum[0][TREE_W-1:CDR_DET_SHIFT]) + sum_t'(tree_sum[1][TREE_W-1:CDR_DET_SHIFT]) +
      sum_t'(low_sum[CDR_DET_SHIFT]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else begin
      sum_q <= sum_base + detector + extra_q;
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
  logic                    rank_move;
  logic                    rank_pending_q;
  logic [     PHASE_W-1:0] rank_advance_q;

  assign update    = update_edge && seq.cdr_run && !loop_csr.cdr_cfg.freeze && !seq.freq_preset &&
      !seq.rank;
  assign rank_move = update_edge && seq.rank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q      <= 1'b0;
      rank_pending_q <= 1'b0;
    end else begin
      pending_q      <= update;
      rank_pending_q <= rank_move;
    end
  end

  // Ranking turns the phase by whole codes and leaves F alone
  always_ff @(posedge clk) begin
    if (update_edge) begin
      rank_advance_q <= {rank_step < max_step ? PI_W'(rank_step) : PI_W'(max_step), PHASE_FRAC'(0)};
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
  logic               rank_write;
  logic [PHASE_W-1:0] phase_q;

  assign freq_clear = !rst_n || !seq.active || seq.acq_start;
  assign write      = rst_n && pending_q;
  assign rank_write = rst_n && rank_pending_q;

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
    end else if (rank_write) begin
      phase_q <= phase_q + rank_advance_q;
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
