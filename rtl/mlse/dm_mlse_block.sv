// =============================================================================
// dm_mlse_block.sv : Viterbi chain of one 32-symbol block
// =============================================================================

module dm_mlse_block
  import dm_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                load,
    input  logic [  MLSE_STEPS-1:0][          Y_W-1:0]          window,
    input  logic [MLSE_STEPS/2-1:0][LEVEL_ENTRIES-1:0][Y_W-1:0] group_table,
    input  logic [MLSE_STEPS/2-1:0][ MLSE_SHIFT_W-1:0]          group_shift,
    input  logic [MLSE_STEPS/2-1:0][MLSE_MARGIN_W-1:0]          stage_margin,
    output logic [  MLSE_BLOCK-1:0][        SYM_W-1:0]          sym,
    output logic [  MLSE_BLOCK-1:0]                             rel,
    output logic                                                merge
);

  localparam int STAGE_STEPS = 2;
  localparam int STAGES = MLSE_STEPS / STAGE_STEPS;
  localparam int TRACE_FIRST = MLSE_WARMUP + MLSE_BLOCK;
  localparam int MAP_STAGES = MLSE_TRACEBACK / 2 - 1;

  typedef logic [MLSE_STATES-1:0][MLSE_PM_W-1:0] pm_set_t;
  typedef logic [MLSE_STATES-1:0][SYM_W-1:0] state_map_t;
  typedef logic [MLSE_STATES-1:0] flag_set_t;

  // outer[inner[s]], the inner map being the later step
  function automatic state_map_t follow(input state_map_t outer, input state_map_t inner);
    state_map_t result;
    for (int s = 0; s < MLSE_STATES; s++) begin
      result[s] = outer[inner[s]];
    end
    return result;
  endfunction

  logic       [Y_W-1:0] step_y       [MLSE_STEPS];
  state_map_t           step_decision[MLSE_STEPS];
  flag_set_t            step_low     [MLSE_STEPS];
  pm_set_t              stage_pm     [    STAGES];

  // ---------------------------------------------------------------------------
  // Symbol travel
  // ---------------------------------------------------------------------------
  // Each y waits in its own chain until the stage ahead of its ACS step turns
  // it into branch metrics. Only the first register of a chain has the load
  // enable, since everything behind it settles once the input holds.
  for (genvar j = 0; j < MLSE_STEPS; j++) begin : g_step
    localparam int GROUP = j / 2;

    if (GROUP == 0) begin : g_front
      assign step_y[j] = window[j];
    end else begin : g_travel
      logic [Y_W-1:0] travel_q[GROUP];

      always_ff @(posedge clk) begin
        if (load) begin
          travel_q[0] <= window[j];
        end
        for (int d = 1; d < GROUP; d++) begin
          travel_q[d] <= travel_q[d-1];
        end
      end

      assign step_y[j] = travel_q[GROUP-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  // The path metrics start from zero at step 0.
  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    pm_set_t                                              pm_in;
    logic    [STAGE_STEPS-1:0][MLSE_STATES-1:0][SYM_W-1:0] decision;
    logic    [STAGE_STEPS-1:0][MLSE_STATES-1:0]            low_margin;

    if (k == 0) begin : g_first
      assign pm_in = '0;
    end else begin : g_next
      assign pm_in = stage_pm[k-1];
    end

    dm_mlse_stage #(
        .FRONT(k == 0)
    ) u_stage (
        .clk       (clk),
        .load      (load),
        .y         ({step_y[2*k+1], step_y[2*k]}),
        .table_y   (group_table[k]),
        .shift     (group_shift[k]),
        .margin    (stage_margin[k]),
        .pm_in     (pm_in),
        .pm        (stage_pm[k]),
        .decision  (decision),
        .low_margin(low_margin)
    );

    assign step_decision[2*k]   = decision[0];
    assign step_decision[2*k+1] = decision[1];
    assign step_low[2*k]        = low_margin[0];
    assign step_low[2*k+1]      = low_margin[1];
  end

  // ---------------------------------------------------------------------------
  // Decided region storage
  // ---------------------------------------------------------------------------
  // Decisions and low-margin bits wait until the last stage is done. The
  // decisions of the first decided step are never followed, so they are
  // dropped.
  logic [MLSE_BLOCK-1:1][MLSE_STATES-1:0][SYM_W-1:0] path_decision;
  logic [MLSE_BLOCK-1:0][MLSE_STATES-1:0]            path_low;

  for (genvar i = 0; i < MLSE_BLOCK; i++) begin : g_decided
    localparam int STEP = MLSE_WARMUP + i;
    localparam int DEPTH = STAGES - STEP / 2;

    flag_set_t low_q[DEPTH];

    always_ff @(posedge clk) begin
      low_q[0] <= step_low[STEP];
      for (int d = 1; d < DEPTH; d++) begin
        low_q[d] <= low_q[d-1];
      end
    end

    assign path_low[i] = low_q[DEPTH-1];

    if (i > 0) begin : g_decision
      state_map_t decision_q[DEPTH];

      always_ff @(posedge clk) begin
        decision_q[0] <= step_decision[STEP];
        for (int d = 1; d < DEPTH; d++) begin
          decision_q[d] <= decision_q[d-1];
        end
      end

      assign path_decision[i] = decision_q[DEPTH-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Traceback region map
  // ---------------------------------------------------------------------------
  // The traceback steps are folded as they arrive into one map from the
  // state at the newest step to the state at the last decided step.
  state_map_t trace_q [MLSE_TRACEBACK];
  state_map_t map_q   [    MAP_STAGES];
  state_map_t end_map;

  always_ff @(posedge clk) begin
    for (int t = 0; t < MLSE_TRACEBACK; t++) begin
      trace_q[t] <= step_decision[TRACE_FIRST+t];
    end
  end

  always_ff @(posedge clk) begin
    map_q[0] <= follow(trace_q[0], trace_q[1]);
    for (int m = 1; m < MAP_STAGES; m++) begin
      map_q[m] <= follow(map_q[m-1], follow(trace_q[2*m], trace_q[2*m+1]));
    end
  end

  assign end_map = follow(
      map_q[MAP_STAGES-1], follow(trace_q[MLSE_TRACEBACK-2], trace_q[MLSE_TRACEBACK-1])
  );

  // ---------------------------------------------------------------------------
  // Traceback
  // ---------------------------------------------------------------------------
  dm_mlse_traceback u_traceback (
      .clk          (clk),
      .pm           (stage_pm[STAGES-1]),
      .end_map      (end_map),
      .path_decision(path_decision),
      .path_low     (path_low),
      .sym          (sym),
      .rel          (rel),
      .merge        (merge)
  );

endmodule
