// =============================================================================
// dm_mlse_stage_checker.sv : modulo ACS steps against exact metrics
// =============================================================================

module dm_mlse_stage_checker
  import dm_pkg::*;
#(
    parameter  int STATES  = MLSE_STATES,
    localparam int STEPS   = 2,
    localparam int PM_W    = mlse_pm_width(STATES),
    localparam int ENTRIES = mlse_entries(STATES)
) (
    input logic clk,

    // Inputs of the even step and the odd step
    input logic [       STATES-1:0][     PM_W-1:0] pm_in,
    input logic [       STATES-1:0][     PM_W-1:0] pm_mid,
    input logic [       STATES-1:0]                last_in,
    input logic [       STATES-1:0]                last_mid,
    input logic [      ENTRIES-1:0][MLSE_BM_W-1:0] bm      [STEPS],
    input logic [MLSE_MARGIN_W-1:0]                margin,

    // Results of both steps
    input logic [STATES-1:0][PM_W-1:0] pm_out,
    input logic [STEPS-1:0][STATES-1:0][SYM_W-1:0] decision,
    input logic [STEPS-1:0][STATES-1:0] low_margin
);

  localparam int WAYS = 4;
  localparam int STATE_W = $clog2(STATES);
  localparam int ENTRY_W = $clog2(ENTRIES);

  // Largest spread of the metrics entering a step, one branch metric for
  // four states and two for eight
  localparam int SPREAD = STATES == MLSE_WIDE_STATES ? 2 * MLSE_BM_MAX : MLSE_BM_MAX;

  typedef logic [STATES-1:0][PM_W-1:0] pm_set_t;
  typedef logic [STATES-1:0][SYM_W-1:0] decision_set_t;

  pm_set_t                    step_pm_in     [STEPS];
  logic          [STATES-1:0] step_last      [STEPS];
  pm_set_t                    step_pm_out    [STEPS];
  logic          [ STEPS-1:0] in_bound;
  decision_set_t              expect_decision[STEPS];
  pm_set_t                    expect_pm      [STEPS];
  logic          [STATES-1:0] expect_low     [STEPS];

  assign step_pm_in[0]  = pm_in;
  assign step_pm_in[1]  = pm_mid;
  assign step_last[0]   = last_in;
  assign step_last[1]   = last_mid;
  assign step_pm_out[0] = pm_mid;
  assign step_pm_out[1] = pm_out;

  // ---------------------------------------------------------------------------
  // Exact reference
  // ---------------------------------------------------------------------------
  // The metrics are read as signed differences to state 0, which are exact
  // while the spread stays within the bound. The reference then works on the
  // distance of every metric above the lowest one.
  always_comb begin
    for (int t = 0; t < STEPS; t++) begin
      int rel[STATES];
      int lowest;
      int highest;
      logic [PM_W-1:0] base;

      for (int s = 0; s < STATES; s++) begin
        rel[s] = int'($signed(step_pm_in[t][s] - step_pm_in[t][0]));
      end
      lowest  = rel[0];
      highest = rel[0];
      for (int s = 1; s < STATES; s++) begin
        lowest  = rel[s] < lowest ? rel[s] : lowest;
        highest = rel[s] > highest ? rel[s] : highest;
      end
      in_bound[t] = highest - lowest <= SPREAD;
      base = step_pm_in[t][0] + PM_W'(lowest);

      for (int ns = 0; ns < STATES; ns++) begin
        int   exact  [WAYS];
        int   left;
        int   right;
        int   winner;
        logic near;

        for (int k = 0; k < WAYS; k++) begin
          logic [STATE_W-1:0] source;
          logic [ENTRY_W-1:0] entry;
          if (STATES == MLSE_WIDE_STATES) begin
            source = STATE_W'(4 * (k / 2) + 2 * (ns % 2) + k % 2);
            entry = ENTRY_W'(16 * (ns / 2) + 4 * (2 * (k / 2) + ns % 2) + 2 * int'(step_last[t][source]) +
                             k % 2);
          end else begin
            source = STATE_W'(k);
            entry  = ENTRY_W'(4 * ns + k);
          end
          exact[k] = rel[source] - lowest + int'(bm[t][entry]);
        end

        // Tree (0, 1), (2, 3), then the two winners, left kept on a tie
        left   = exact[0] <= exact[1] ? 0 : 1;
        right  = exact[2] <= exact[3] ? 2 : 3;
        winner = exact[left] <= exact[right] ? left : right;

        near   = 1'b0;
        for (int k = 0; k < WAYS; k++) begin
          if (k != winner && exact[k] - exact[winner] < int'(margin)) begin
            near = 1'b1;
          end
        end

        expect_decision[t][ns] = SYM_W'(winner);
        expect_pm[t][ns]       = base + PM_W'(exact[winner]);
        expect_low[t][ns]      = near;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Modulo compare
  // ---------------------------------------------------------------------------
  // Within the spread bound every modulo compare must decide as the exact one,
  // for the decision, the new metric and the low-margin flag.
  for (genvar t = 0; t < STEPS; t++) begin : g_step
    a_modulo_decision :
    assert property (@(posedge clk) in_bound[t] |-> decision[t] == expect_decision[t])
    else $error("ACS step %0d decision differs from the exact compare", t);

    a_modulo_metric :
    assert property (@(posedge clk) in_bound[t] |-> step_pm_out[t] == expect_pm[t])
    else $error("ACS step %0d metric differs from the exact compare", t);

    a_modulo_low_margin :
    assert property (@(posedge clk) in_bound[t] |-> low_margin[t] == expect_low[t])
    else $error("ACS step %0d low-margin flag differs from the exact compare", t);
  end

endmodule
