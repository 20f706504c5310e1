// =============================================================================
// dm_mlse_checker.sv : MLSE validity, output and counter assertions
// =============================================================================

module dm_mlse_checker
  import dm_pkg::*;
#(
    parameter  int LANES   = LANE_WIDTH_DEFAULT,
    parameter  int STATES  = MLSE_STATES,
    localparam int MERGE_W = $clog2(LANES / MLSE_BLOCK + 1),
    localparam int ENTRIES = mlse_entries(STATES),
    localparam int PM_W    = mlse_pm_width(STATES)
) (
    input logic clk,
    input logic rst_n,

    // Input side
    input logic                                 in_valid,
    input logic                                 enable,
    input logic                                 clear,
    input logic      [      LANES-1:0][Y_W-1:0] in_y,
    input logic      [      LANES-1:0][Y_W-1:0] in_y_q,
    input logic      [MLSE_WARMUP-1:0][Y_W-1:0] in_tail_q,
    input logic      [    ENTRIES-1:0][Y_W-1:0] in_table_q,
    input mlse_cfg_t                            in_cfg_q,
    input logic      [    ENTRIES-1:0][Y_W-1:0] level_table,

    // Table and settings of every branch metric group and ACS stage
    input logic      [MLSE_STEPS/2-1:0][      ENTRIES-1:0][Y_W-1:0] group_table,
    input logic      [MLSE_STEPS/2-1:0][ MLSE_SHIFT_W-1:0]          group_shift,
    input logic      [MLSE_STEPS/2-1:0][MLSE_MARGIN_W-1:0]          stage_margin,
    input mlse_cfg_t                                                cfg,

    // Output side
    input logic                          out_valid,
    input logic                          out_mlse,
    input logic [  LANES-1:0][  Y_W-1:0] out_y,
    input logic [  LANES-1:0][SYM_W-1:0] out_sym,
    input logic [  LANES-1:0]            out_rel,
    input logic [COUNT_W-1:0]            merges,
    input logic [COUNT_W-1:0]            vectors,
    input logic [MERGE_W-1:0]            out_merges,

    // Path metrics and front branch metrics of the first block
    input logic [ STATES-1:0][     PM_W-1:0] stage_pm[MLSE_STEPS/2],
    input logic [ENTRIES-1:0][MLSE_BM_W-1:0] front_bm[           2]
);

  localparam int BLOCKS = LANES / MLSE_BLOCK;

  // A vector leaves MLSE_LATENCY cycles after the FFE output and needs rst_n
  // high from one cycle before its ADC vector, INGRESS_LATENCY + FFE_LATENCY
  // + 1 cycles before the FFE output.
  localparam int HISTORY = MLSE_LATENCY + INGRESS_LATENCY + FFE_LATENCY + 1;
  localparam int RUN_W = $clog2(HISTORY + 1);
  localparam int NEXT_AGE = MLSE_LATENCY - 1;
  localparam int OK_DEPTH = NEXT_AGE + 2;
  localparam logic [COUNT_W-1:0] MERGE_STEP = BLOCKS;

  logic                in_ok;
  logic [   RUN_W-1:0] run_q;
  logic                settled;
  logic [OK_DEPTH-1:0] ok_history;
  logic                expect_valid;

  assign in_ok   = in_valid && enable;
  assign settled = run_q == RUN_W'(HISTORY);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= '0;
    end else if (!settled) begin
      run_q <= run_q + 1'b1;
    end
  end

  // Bit k holds in_ok of k + 1 cycles ago, kept through rst_n on purpose.
  always_ff @(posedge clk) begin
    ok_history <= {ok_history[OK_DEPTH-2:0], in_ok};
  end

  // Vectors v + 1, v and v - 1 were at the FFE output 49, 50 and 51 cycles ago
  assign expect_valid = settled && &ok_history[OK_DEPTH-1:NEXT_AGE-1];

  // ---------------------------------------------------------------------------
  // Validity
  // ---------------------------------------------------------------------------
  a_valid_rule :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == expect_valid)
  else $error("mlse_out.valid breaks the validity rule");

  // ---------------------------------------------------------------------------
  // Output contents
  // ---------------------------------------------------------------------------
  a_mlse_flag :
  assert property (@(posedge clk) disable iff (!rst_n) out_mlse && out_y == '0)
  else $error("mlse_out.mlse low or y driven");

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> out_sym == '0 && out_rel == '0)
  else $error("decisions on an invalid vector");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_sym, out_rel}
  ))
  else $error("unknown decisions on a valid vector");

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  a_counters_clear :
  assert property (@(posedge clk) !rst_n || clear |=> merges == '0 && vectors == '0)
  else $error("MLSE counters not cleared");

  a_vectors_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> vectors == ($past(
      vectors
  ) == '1 ? '1 : $past(
      vectors
  ) + COUNT_W'($past(
      out_valid
  ))))
  else $error("MLSE_VECTORS did not follow the decided vectors");

  a_merges_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> merges >= $past(
      merges
  ) && merges - $past(
      merges
  ) <= MERGE_STEP && (merges == $past(
      merges
  ) || $past(
      out_valid
  )))
  else $error("MLSE_MERGES moved backwards, too far or without a vector");

  a_out_merges_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> out_merges == '0)
  else $error("merge count without a vector");

  a_out_merges_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear && merges <= '1 - MERGE_STEP |=> merges == $past(
      merges
  ) + COUNT_W'($past(
      out_merges
  )))
  else $error("MLSE_MERGES did not add the merge count of the vector");

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  a_input_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> $stable(
      in_y_q
  ) && $stable(
      in_tail_q
  ) && $stable(
      in_table_q
  ) && $stable(
      in_cfg_q
  ))
  else $error("MLSE input registers moved while disabled");

  a_input_load :
  assert property (@(posedge clk) disable iff (!rst_n) enable |=> in_y_q == $past(in_y))
  else $error("MLSE input register missed a vector");

  a_table_load :
  assert property (@(posedge clk) disable iff (!rst_n) enable |=> in_table_q == $past(level_table))
  else $error("MLSE input register missed the level table");

  // ---------------------------------------------------------------------------
  // Table of a vector
  // ---------------------------------------------------------------------------
  // Group g of a vector forms its branch metrics g cycles after group 0, so
  // every step of every block must see the table the vector was taken with.
  // Each group is held to the group ahead of it one cycle before, which
  // chains back to the input register.
  localparam int GROUPS = MLSE_STEPS / 2;

  a_table_first_group :
  assert property (@(posedge clk) group_table[0] == in_table_q)
  else $error("first branch metric group does not use the input table");

  for (genvar g = 1; g < GROUPS; g++) begin : g_group
    a_table_held :
    assert property (@(posedge clk) disable iff (!rst_n || !settled) group_table[g] == $past(
        group_table[g-1]
    ))
    else $error("branch metric group %0d saw another table than its vector", g);
  end

  // ---------------------------------------------------------------------------
  // One table and one setting per vector
  // ---------------------------------------------------------------------------
  // Group g forms the branch metrics of the vector taken g + 1 cycles ago,
  // and ACS stage g runs one cycle later. A setting applies to the vector at
  // the FFE output CFG_DELAY cycles on, and settled covers that span of rst_n.
  localparam int CFG_DELAY = INGRESS_LATENCY + FFE_LATENCY + 1;
  localparam int TABLE_DEPTH = GROUPS;
  localparam int CFG_DEPTH = GROUPS + 1 + CFG_DELAY;

  logic      [TABLE_DEPTH-1:0][ENTRIES-1:0][Y_W-1:0] table_history;
  mlse_cfg_t [  CFG_DEPTH-1:0]                       cfg_history;

  // Entry d holds the value of d + 1 cycles ago
  always_ff @(posedge clk) begin
    table_history <= {table_history[TABLE_DEPTH-2:0], level_table};
    cfg_history   <= {cfg_history[CFG_DEPTH-2:0], cfg};
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_vector
    a_vector_table :
    assert property (@(posedge clk) disable iff (!rst_n || !settled)
        ok_history[g] |-> group_table[g] == table_history[g])
    else $error("branch metric group %0d mixed another table into its vector", g);

    a_vector_shift :
    assert property (@(posedge clk) disable iff (!rst_n || !settled)
        ok_history[g] |-> group_shift[g] == cfg_history[g+CFG_DELAY].bm_shift)
    else $error("branch metric group %0d used the shift of another vector", g);

    a_vector_margin :
    assert property (@(posedge clk) disable iff (!rst_n || !settled)
        ok_history[g+1] |-> stage_margin[g] == cfg_history[g+1+CFG_DELAY].margin)
    else $error("ACS stage %0d used the margin of another vector", g);
  end

  // ---------------------------------------------------------------------------
  // Metric spread
  // ---------------------------------------------------------------------------
  // Every stage of the first block must keep its metrics within the bound
  // that makes the modulo compare exact, one branch metric for four states
  // and two for eight.
  localparam int SPREAD = STATES == MLSE_WIDE_STATES ? 2 * MLSE_BM_MAX : MLSE_BM_MAX;

  logic [GROUPS-1:0] spread_ok;

  always_comb begin
    for (int k = 0; k < GROUPS; k++) begin
      int rel;
      int lowest;
      int highest;
      lowest  = 0;
      highest = 0;
      for (int s = 1; s < STATES; s++) begin
        rel     = int'($signed(stage_pm[k][s] - stage_pm[k][0]));
        lowest  = rel < lowest ? rel : lowest;
        highest = rel > highest ? rel : highest;
      end
      spread_ok[k] = highest - lowest <= SPREAD;
    end
  end

  a_metric_spread :
  assert property (@(posedge clk) disable iff (!rst_n || !settled) &spread_ok)
  else $error("MLSE metric spread past the modulo bound");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  // The metric of state 0 grows by less than half its range from one stage to
  // the next, so a top bit that falls between stages marks a wrap.
  localparam int STAGES = MLSE_STEPS / 2;
  localparam int PM_TOP = PM_W - 1;

  logic [STAGES-1:0] pm_top_q;
  logic              metric_wrap;

  always_ff @(posedge clk) begin
    for (int k = 0; k < STAGES; k++) begin
      pm_top_q[k] <= stage_pm[k][0][PM_TOP];
    end
  end

  always_comb begin
    metric_wrap = 1'b0;
    for (int k = 1; k < STAGES; k++) begin
      metric_wrap |= pm_top_q[k-1] && !stage_pm[k][0][PM_TOP];
    end
  end

  c_mlse_metric_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) enable && out_valid && out_mlse && metric_wrap);

  // ---------------------------------------------------------------------------
  // Eight-state cover points
  // ---------------------------------------------------------------------------
  if (STATES == MLSE_WIDE_STATES) begin : g_wide_cover
    // Ages of the end metrics and the front branch metrics of the vector that
    // leaves on mlse_out, counted back from its output cycle
    localparam int END_AGE = MLSE_LATENCY - STAGES - 2;
    localparam int FRONT_AGE = MLSE_LATENCY - 2;
    localparam int STATE_W = $clog2(STATES);

    typedef logic [STATE_W-1:0] state_t;
    typedef logic [STATES-1:0][PM_W-1:0] pm_set_t;

    state_t                 best;
    state_t                 best_history      [END_AGE];
    logic                   bm_saturated;
    logic   [FRONT_AGE-1:0] saturated_history;
    state_t                 best_out;
    logic                   saturated_out;
    logic                   deciding;

    // Modulo compare, the left state wins a tie
    function automatic state_t lower(input pm_set_t metric, input state_t left,
                                     input state_t right);
      logic [PM_W-1:0] diff;
      diff = metric[left] - metric[right];
      return diff[PM_TOP] || diff == '0 ? left : right;
    endfunction

    // Best end state by the pair tree
    function automatic state_t best_state(input pm_set_t metric);
      state_t w01;
      state_t w23;
      state_t w45;
      state_t w67;
      w01 = lower(metric, 3'd0, 3'd1);
      w23 = lower(metric, 3'd2, 3'd3);
      w45 = lower(metric, 3'd4, 3'd5);
      w67 = lower(metric, 3'd6, 3'd7);
      return lower(metric, lower(metric, w01, w23), lower(metric, w45, w67));
    endfunction

    assign best = best_state(stage_pm[STAGES-1]);

    always_comb begin
      bm_saturated = 1'b0;
      for (int s = 0; s < 2; s++) begin
        for (int i = 0; i < ENTRIES; i++) begin
          bm_saturated |= front_bm[s][i] == MLSE_BM_W'(MLSE_BM_MAX);
        end
      end
    end

    // Age both with the vector
    always_ff @(posedge clk) begin
      best_history[0]   <= best;
      saturated_history <= {saturated_history[FRONT_AGE-2:0], bm_saturated};
      for (int d = 1; d < END_AGE; d++) begin
        best_history[d] <= best_history[d-1];
      end
    end

    assign best_out      = best_history[END_AGE-1];
    assign saturated_out = saturated_history[FRONT_AGE-1];
    assign deciding      = enable && out_valid && out_mlse;

    // Survivor of every end state
    c_mlse8_survivor_0 :
    cover property (@(posedge clk) disable iff (!rst_n) deciding && best_out == 3'd0);
    c_mlse8_survivor_1 :
    cover property (@(posedge clk) disable iff (!rst_n) deciding && best_out == 3'd1);
    c_mlse8_survivor_2 :
    cover property (@(posedge clk) disable iff (!rst_n) deciding && best_out == 3'd2);
    c_mlse8_survivor_3 :
    cover property (@(posedge clk) disable iff (!rst_n) deciding && best_out == 3'd3);
    c_mlse8_survivor_4 :
    cover property (@(posedge clk) disable iff (!rst_n) deciding && best_out == 3'd4);
    c_mlse8_survivor_5 :
    cover property (@(posedge clk) disable iff (!rst_n) deciding && best_out == 3'd5);
    c_mlse8_survivor_6 :
    cover property (@(posedge clk) disable iff (!rst_n) deciding && best_out == 3'd6);
    c_mlse8_survivor_7 :
    cover property (@(posedge clk) disable iff (!rst_n) deciding && best_out == 3'd7);

    // Branch metric clipped at 2047
    c_mlse8_bm_saturated :
    cover property (@(posedge clk) disable iff (!rst_n) deciding && saturated_out);

    // A merge event is an overlap-deficit event. The other half of the
    // definition needs the full-length run, which only the model has.
    c_mlse8_overlap_deficit :
    cover property (@(posedge clk) disable iff (!rst_n) deciding && out_merges != '0 && !clear);
  end else begin : g_narrow_cover
    logic unused_bm;

    assign unused_bm = ^{front_bm[0], front_bm[1]};
  end

endmodule
