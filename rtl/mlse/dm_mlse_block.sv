// =============================================================================
// dm_mlse_block.sv : Viterbi chain of one 32-symbol block
// =============================================================================

module dm_mlse_block
  import dm_pkg::*;
#(
    parameter  int STATES  = MLSE_STATES,
    localparam int ENTRIES = mlse_entries(STATES)
) (
    input  logic                                                clk,
    input  logic                                                load,
    input  logic [  MLSE_STEPS-1:0][          Y_W-1:0]          window,
    input  logic [MLSE_STEPS/2-1:0][      ENTRIES-1:0][Y_W-1:0] group_table,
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
  localparam int PM_W = mlse_pm_width(STATES);
  localparam int STATE_W = $clog2(STATES);

  typedef logic [STATES-1:0][PM_W-1:0] pm_set_t;
  typedef logic [STATES-1:0][SYM_W-1:0] decision_set_t;
  typedef logic [STATES-1:0][STATE_W-1:0] state_map_t;
  typedef logic [STATES-1:0] flag_set_t;

  // State one step back from every state. A four-state decision is that
  // state, an eight-state one supplies all but the subset bit.
  function automatic state_map_t step_map(input decision_set_t decision);
    state_map_t result;
    for (int s = 0; s < STATES; s++) begin
      result[s][0]         = decision[s][0];
      result[s][STATE_W-1] = decision[s][1];
      if (STATES == MLSE_WIDE_STATES) begin
        result[s][1] = s[0];
      end
    end
    return result;
  endfunction

  // outer[inner[s]], the inner map being the later step
  function automatic state_map_t follow(input state_map_t outer, input state_map_t inner);
    state_map_t result;
    for (int s = 0; s < STATES; s++) begin
      result[s] = outer[inner[s]];
    end
    return result;
  endfunction

  logic          [Y_W-1:0] step_y       [MLSE_STEPS];
  decision_set_t           step_decision[MLSE_STEPS];
  flag_set_t               step_low     [MLSE_STEPS];
  pm_set_t                 stage_pm     [    STAGES];
  flag_set_t               stage_last   [    STAGES];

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
  // The path metrics and survivor bits start from zero at step 0.
  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    pm_set_t                                            pm_in;
    flag_set_t                                          last_in;
    logic      [STAGE_STEPS-1:0][STATES-1:0][SYM_W-1:0] decision;
    logic      [STAGE_STEPS-1:0][STATES-1:0]            low_margin;

    if (k == 0) begin : g_first
      assign pm_in   = '0;
      assign last_in = '0;
    end else begin : g_next
      assign pm_in   = stage_pm[k-1];
      assign last_in = stage_last[k-1];
    end

    dm_mlse_stage #(
        .STATES(STATES),
        .FRONT (k == 0)
    ) u_stage (
        .clk       (clk),
        .load      (load),
        .y         ({step_y[2*k+1], step_y[2*k]}),
        .table_y   (group_table[k]),
        .shift     (group_shift[k]),
        .margin    (stage_margin[k]),
        .pm_in     (pm_in),
        .last_in   (last_in),
        .pm        (stage_pm[k]),
        .last      (stage_last[k]),
        .decision  (decision),
        .low_margin(low_margin)
    );

    assign step_decision[2*k]   = decision[0];
    assign step_decision[2*k+1] = decision[1];
    assign step_low[2*k]        = low_margin[0];
    assign step_low[2*k+1]      = low_margin[1];
  end

  logic unused_last;
  assign unused_last = ^stage_last[STAGES-1];

  // ---------------------------------------------------------------------------
  // Decided region storage
  // ---------------------------------------------------------------------------
  // Decisions and low-margin bits wait until the last stage is done. The
  // decisions of the first decided step are never followed, so they are
  // dropped.
  logic [MLSE_BLOCK-1:1][STATES-1:0][STATE_W-1:0] path_map;
  logic [MLSE_BLOCK-1:0][STATES-1:0]              path_low;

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
      decision_set_t decision_q[DEPTH];

      always_ff @(posedge clk) begin
        decision_q[0] <= step_decision[STEP];
        for (int d = 1; d < DEPTH; d++) begin
          decision_q[d] <= decision_q[d-1];
        end
      end

      assign path_map[i] = step_map(decision_q[DEPTH-1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Traceback region map
  // ---------------------------------------------------------------------------
  // The traceback steps are folded as they arrive into one map from the
  // state at the newest step to the state at the last decided step.
  decision_set_t trace_q [MLSE_TRACEBACK];
  state_map_t    map_q   [    MAP_STAGES];
  state_map_t    end_map;

  always_ff @(posedge clk) begin
    for (int t = 0; t < MLSE_TRACEBACK; t++) begin
      trace_q[t] <= step_decision[TRACE_FIRST+t];
    end
  end

  always_ff @(posedge clk) begin
    map_q[0] <= follow(step_map(trace_q[0]), step_map(trace_q[1]));
    for (int m = 1; m < MAP_STAGES; m++) begin
      map_q[m] <= follow(map_q[m-1], follow(step_map(trace_q[2*m]), step_map(trace_q[2*m+1])));
    end
  end

  assign end_map = follow(
      map_q[MAP_STAGES-1],
      follow(
          step_map(trace_q[MLSE_TRACEBACK-2]), step_map(trace_q[MLSE_TRACEBACK-1]))
  );

  // ---------------------------------------------------------------------------
  // Traceback
  // ---------------------------------------------------------------------------
  dm_mlse_traceback #(
      .STATES(STATES)
  ) u_traceback (
      .clk     (clk),
      .pm      (stage_pm[STAGES-1]),
      .end_map (end_map),
      .path_map(path_map),
      .path_low(path_low),
      .sym     (sym),
      .rel     (rel),
      .merge   (merge)
  );

endmodule
