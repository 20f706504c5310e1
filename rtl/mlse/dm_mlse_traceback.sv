// =============================================================================
// dm_mlse_traceback.sv : best state, merge check and block decisions
// =============================================================================

module dm_mlse_traceback
  import dm_pkg::*;
(
    input  logic                                               clk,
    input  logic [MLSE_STATES-1:0][  MLSE_PM_W-1:0]            pm,
    input  logic [MLSE_STATES-1:0][      SYM_W-1:0]            end_map,
    input  logic [ MLSE_BLOCK-1:1][MLSE_STATES-1:0][SYM_W-1:0] path_decision,
    input  logic [ MLSE_BLOCK-1:0][MLSE_STATES-1:0]            path_low,
    output logic [ MLSE_BLOCK-1:0][      SYM_W-1:0]            sym,
    output logic [ MLSE_BLOCK-1:0]                             rel,
    output logic                                               merge
);

  localparam int LEVELS = $clog2(MLSE_BLOCK);
  localparam int TOP = MLSE_PM_W - 1;

  typedef logic [MLSE_STATES-1:0][SYM_W-1:0] state_map_t;

  function automatic state_map_t compose_maps(input state_map_t outer, input state_map_t inner);
    state_map_t result;
    for (int s = 0; s < MLSE_STATES; s++) begin
      result[s] = outer[inner[s]];
    end
    return result;
  endfunction

  // Modulo compare, a <= b
  function automatic logic not_above(input logic [MLSE_PM_W-1:0] a, input logic [MLSE_PM_W-1:0] b);
    logic [MLSE_PM_W-1:0] diff;
    diff = a - b;
    return diff[TOP] || diff == '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Best end state
  // ---------------------------------------------------------------------------
  sym_t best_low;
  sym_t best_high;
  sym_t best;

  assign best_low  = not_above(pm[0], pm[1]) ? SYM_W'(0) : SYM_W'(1);
  assign best_high = not_above(pm[2], pm[3]) ? SYM_W'(2) : SYM_W'(3);
  assign best      = not_above(pm[best_low], pm[best_high]) ? best_low : best_high;

  // ---------------------------------------------------------------------------
  // Decided states as maps of the last decided state
  // ---------------------------------------------------------------------------
  // A suffix scan of the decision maps gives, for every decided step, its
  // state as a function of the state at the last decided step. It does not
  // wait for the best state.
  state_map_t scan[LEVELS+1][MLSE_BLOCK];

  always_comb begin
    for (int s = 0; s < MLSE_STATES; s++) begin
      scan[0][MLSE_BLOCK-1][s] = SYM_W'(s);
    end
    for (int i = 0; i < MLSE_BLOCK - 1; i++) begin
      scan[0][i] = path_decision[i+1];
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
  sym_t                                              last_state_q;
  logic                                              merge_q;
  logic [MLSE_BLOCK-1:0][MLSE_STATES-1:0][SYM_W-1:0] state_table_q;
  logic [MLSE_BLOCK-1:0][MLSE_STATES-1:0]            low_table_q;

  always_ff @(posedge clk) begin
    last_state_q <= end_map[best];
    merge_q <= end_map[0] != end_map[1] || end_map[0] != end_map[2] || end_map[0] != end_map[3];
    for (int i = 0; i < MLSE_BLOCK; i++) begin
      for (int s = 0; s < MLSE_STATES; s++) begin
        state_table_q[i][s] <= scan[LEVELS][i][s];
        low_table_q[i][s]   <= path_low[i][scan[LEVELS][i][s]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Second cycle: symbols and flags
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int i = 0; i < MLSE_BLOCK; i++) begin
      sym[i] <= state_table_q[i][last_state_q];
      rel[i] <= !low_table_q[i][last_state_q];
    end
    merge <= merge_q;
  end

endmodule
