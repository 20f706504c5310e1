// =============================================================================
// dm_mlse_traceback.sv : best state, merge check and block decisions
// =============================================================================

module dm_mlse_traceback
  import dm_pkg::*;
#(
    parameter  int STATES  = MLSE_STATES,
    localparam int PM_W    = mlse_pm_width(STATES),
    localparam int STATE_W = $clog2(STATES)
) (
    input  logic                                            clk,
    input  logic [    STATES-1:0][   PM_W-1:0]              pm,
    input  logic [    STATES-1:0][STATE_W-1:0]              end_map,
    input  logic [MLSE_BLOCK-1:1][ STATES-1:0][STATE_W-1:0] path_map,
    input  logic [MLSE_BLOCK-1:0][ STATES-1:0]              path_low,
    output logic [MLSE_BLOCK-1:0][  SYM_W-1:0]              sym,
    output logic [MLSE_BLOCK-1:0]                           rel,
    output logic                                            merge
);

  localparam int LEVELS = $clog2(MLSE_BLOCK);
  localparam int TOP = PM_W - 1;

  typedef logic [STATE_W-1:0] state_t;
  typedef logic [STATES-1:0][PM_W-1:0] pm_set_t;
  typedef logic [STATES-1:0][STATE_W-1:0] state_map_t;

  function automatic state_map_t compose_maps(input state_map_t outer, input state_map_t inner);
    state_map_t result;
    for (int s = 0; s < STATES; s++) begin
      result[s] = outer[inner[s]];
    end
    return result;
  endfunction

  // Modulo compare, a <= b
  function automatic logic not_above(input logic [PM_W-1:0] a, input logic [PM_W-1:0] b);
    logic [PM_W-1:0] diff;
    diff = a - b;
    return diff[TOP] || diff == '0;
  endfunction

  // Pairs (0,1), (2,3) and so on, then their winners pair by pair. The
  // winners overwrite the front of the list as it shrinks.
  function automatic state_t best_state(input pm_set_t metric);
    state_t contender[STATES];
    for (int s = 0; s < STATES; s++) begin
      contender[s] = state_t'(s);
    end
    for (int count = STATES >> 1; count > 0; count >>= 1) begin
      for (int i = 0; i < count; i++) begin
        contender[i] = not_above(metric[contender[2*i]], metric[contender[2*i+1]]) ?
            contender[2*i] : contender[2*i+1];
      end
    end
    return contender[0];
  endfunction

  // ---------------------------------------------------------------------------
  // Best end state
  // ---------------------------------------------------------------------------
  state_t best;

  assign best = best_state(pm);

  // ---------------------------------------------------------------------------
  // Decided states as maps of the last decided state
  // ---------------------------------------------------------------------------
  // A suffix scan of the decision maps gives, for every decided step, its
  // state as a function of the state at the last decided step. It does not
  // wait for the best state.
  state_map_t scan[LEVELS+1][MLSE_BLOCK];

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      scan[0][MLSE_BLOCK-1][s] = STATE_W'(s);
    end
    for (int i = 0; i < MLSE_BLOCK - 1; i++) begin
      scan[0][i] = path_map[i+1];
    end
    for (int l = 0; l < LEVELS; l++) begin
      for (int i = 0; i < MLSE_BLOCK; i++) begin
        if (i + (1 << l) < MLSE_BLOCK) begin
          scan[l+1][i] = compose_maps(scan[l][i], scan[l][i+(1<<l)]);
        end else begin
          scan[l+1][i] = scan[l][i];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First cycle: last decided state, merge check, lookup tables
  // ---------------------------------------------------------------------------
  // The symbol is the upper SYM_W bits of a state.
  logic                                           split;
  state_t                                         last_state_q;
  logic                                           merge_q;
  logic   [MLSE_BLOCK-1:0][STATES-1:0][SYM_W-1:0] sym_table_q;
  logic   [MLSE_BLOCK-1:0][STATES-1:0]            low_table_q;

  always_comb begin
    split = 1'b0;
    for (int s = 1; s < STATES; s++) begin
      split |= end_map[s] != end_map[0];
    end
  end

  always_ff @(posedge clk) begin
    last_state_q <= end_map[best];
    merge_q      <= split;
    for (int i = 0; i < MLSE_BLOCK; i++) begin
      for (int s = 0; s < STATES; s++) begin
        sym_table_q[i][s] <= scan[LEVELS][i][s][STATE_W-1-:SYM_W];
        low_table_q[i][s] <= path_low[i][scan[LEVELS][i][s]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Second cycle: symbols and flags
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int i = 0; i < MLSE_BLOCK; i++) begin
      sym[i] <= sym_table_q[i][last_state_q];
      rel[i] <= !low_table_q[i][last_state_q];
    end
    merge <= merge_q;
  end

endmodule
