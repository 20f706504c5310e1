// =============================================================================
// dm_seq_rank.sv : preset ranking scores and search order
// =============================================================================

module dm_seq_rank
  import dm_pkg::*;
(
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          ranking,
    input  logic                                                          clear_scores,
    input  logic                                                          clear_order,
    input  logic                                                          form,
    input  logic [                   SEQ_TIMER_W-1:0]                     timer,
    input  logic [              SEQ_RANK_COUNT_W-1:0]                     count_setting,
    input  logic [               SEQ_RANK_LOG2_W-1:0]                     log2_setting,
    input  logic [$clog2(SEQ_LOCK_POSITIONS + 1)-1:0]                     count,
    input  logic                                                          last_valid,
    input  logic [                PRESET_INDEX_W-1:0]                     last,
    output logic [              SEQ_RANK_COUNT_W-1:0]                     used,
    output logic                                                          done,
    output logic                                                          load,
    output logic [                PRESET_INDEX_W-1:0]                     load_index,
    output logic [                       PRESETS-1:0][   SEQ_SCORE_W-1:0] score,
    output logic [                       PRESETS-1:0][PRESET_INDEX_W-1:0] order
);

  localparam int PLACE_W = PRESET_INDEX_W + 1;
  localparam int SLOT_END_W = SEQ_TIMER_W + 1;
  localparam logic [SEQ_SCORE_W-1:0] SCORE_MAX = '1;

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  logic [SEQ_RANK_LOG2_W-1:0] half_log2;
  logic [SEQ_RANK_LOG2_W-1:0] slot_log2;
  logic                       add;

  always_comb begin
    if (count_setting == '0) begin
      used = SEQ_RANK_COUNT_W'(1);
    end else if (count_setting > SEQ_RANK_COUNT_W'(PRESETS)) begin
      used = SEQ_RANK_COUNT_W'(PRESETS);
    end else begin
      used = count_setting;
    end

    if (log2_setting < SEQ_RANK_LOG2_W'(SEQ_RANK_MIN)) begin
      half_log2 = SEQ_RANK_LOG2_W'(SEQ_RANK_MIN);
    end else if (log2_setting > SEQ_RANK_LOG2_W'(SEQ_RANK_MAX)) begin
      half_log2 = SEQ_RANK_LOG2_W'(SEQ_RANK_MAX);
    end else begin
      half_log2 = log2_setting;
    end
  end

  assign slot_log2  = half_log2 + 1'b1;
  assign load_index = PRESET_INDEX_W'(timer >> slot_log2);

  // The end compare is an inequality, so a shorter setting written during
  // ranking ends it at the next cycle instead of after a timer wrap
  assign done       = SLOT_END_W'(timer) + 1'b1 >= SLOT_END_W'(used) << slot_log2;
  assign load       = ranking && (timer & ~({SEQ_TIMER_W{1'b1}} << slot_log2)) == '0;
  assign add        = ranking && timer[half_log2];

  // ---------------------------------------------------------------------------
  // Scores
  // ---------------------------------------------------------------------------
  logic [PRESETS-1:0][SEQ_SCORE_W-1:0] score_q;
  logic [PRESETS-1:0][SEQ_SCORE_W-1:0] score_d;
  logic [PRESETS-1:0][SEQ_SCORE_W-1:0] raised;
  logic [PRESETS-1:0]                  adding;

  always_comb begin
    for (int i = 0; i < PRESETS; i++) begin
      logic [SEQ_SCORE_W:0] sum;
      sum       = (SEQ_SCORE_W + 1)'(score_q[i]) + (SEQ_SCORE_W + 1)'(count);
      raised[i] = sum[SEQ_SCORE_W] ? SCORE_MAX : sum[SEQ_SCORE_W-1:0];
      adding[i] = add && load_index == PRESET_INDEX_W'(i);
      if (clear_scores) begin
        score_d[i] = '0;
      end else if (adding[i]) begin
        score_d[i] = raised[i];
      end else begin
        score_d[i] = score_q[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      score_q <= '0;
    end else begin
      score_q <= score_d;
    end
  end

  assign score = score_q;

  // ---------------------------------------------------------------------------
  // Stable sort
  // ---------------------------------------------------------------------------
  // The sort takes the scores as they are written at the same edge, which
  // includes the last cycle of the last slot. Every compare is formed with
  // and without that cycle's count, and the slot only selects one, which
  // keeps the adder off the path from the ranking settings. Presets beyond
  // the ones ranked sort behind them in index order. The idle presets are
  // the highest indices, so an idle i takes every lower j ahead of it.
  logic [PRESETS-1:0]              idle;
  logic [PRESETS-1:0][PRESETS-1:0] ahead;
  logic [PRESETS-1:0][PLACE_W-1:0] place;
  logic [PRESETS-1:0][PLACE_W-1:0] placed;
  logic [PLACE_W-1:0]              last_place;

  // ahead[j][i]: preset j sorts before preset i, for j below i
  always_comb begin
    ahead = '0;
    for (int i = 0; i < PRESETS; i++) begin
      idle[i] = SEQ_RANK_COUNT_W'(i) >= used;
    end
    for (int i = 1; i < PRESETS; i++) begin
      for (int j = 0; j < i; j++) begin
        logic score_ahead;
        if (adding[j]) begin
          score_ahead = raised[j] <= score_q[i];
        end else if (adding[i]) begin
          score_ahead = score_q[j] <= raised[i];
        end else begin
          score_ahead = score_q[j] <= score_q[i];
        end
        ahead[j][i] = idle[i] || score_ahead;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < PRESETS; i++) begin
      place[i] = '0;
      for (int j = 0; j < PRESETS; j++) begin
        if (j < i && ahead[j][i]) begin
          place[i] = place[i] + 1'b1;
        end else if (j > i && !ahead[i][j]) begin
          place[i] = place[i] + 1'b1;
        end
      end
    end
  end

  // Last-locked preset to the front
  assign last_place = place[last];

  always_comb begin
    for (int i = 0; i < PRESETS; i++) begin
      if (!last_valid) begin
        placed[i] = place[i];
      end else if (PRESET_INDEX_W'(i) == last) begin
        placed[i] = '0;
      end else if (place[i] < last_place) begin
        placed[i] = place[i] + 1'b1;
      end else begin
        placed[i] = place[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Order
  // ---------------------------------------------------------------------------
  logic [PRESETS-1:0][PRESET_INDEX_W-1:0] order_q;
  logic [PRESETS-1:0][PRESET_INDEX_W-1:0] order_d;

  always_comb begin
    for (int k = 0; k < PRESETS; k++) begin
      order_d[k] = '0;
      for (int i = 0; i < PRESETS; i++) begin
        if (placed[i] == PLACE_W'(k)) begin
          order_d[k] = order_d[k] | PRESET_INDEX_W'(i);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_q <= '0;
    end else if (clear_order) begin
      order_q <= '0;
    end else if (form) begin
      order_q <= order_d;
    end
  end

  assign order = order_q;

endmodule
