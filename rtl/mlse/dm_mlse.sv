// =============================================================================
// dm_mlse.sv : sliding-block Viterbi detector
// =============================================================================

module dm_mlse
  import dm_pkg::*;
#(
    parameter  int LANES   = LANE_WIDTH_DEFAULT,
    parameter  int STATES  = MLSE_STATES,
    localparam int MERGE_W = $clog2(LANES / MLSE_BLOCK + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
           dm_ffe_if.snk                    ffe_in,
           dm_level_if.mlse                 level,
           dm_csr_if.mlse                   csr,
           dm_decision_if.src               mlse_out,
    output logic              [MERGE_W-1:0] merges
);

  // ---------------------------------------------------------------------------
  // Geometry and latency
  // ---------------------------------------------------------------------------
  localparam int BLOCKS = LANES / MLSE_BLOCK;
  localparam int STAGES = MLSE_STEPS / 2;
  localparam int ENTRIES = mlse_entries(STATES);

  // Settings in cycle c apply to the vector at the FFE output in cycle
  // c + CFG_STAGES, as in the slicer core.
  localparam int CFG_STAGES = INGRESS_LATENCY + FFE_LATENCY + 1;

  // Input register, block wait, chain and two traceback cycles
  localparam int TRACEBACK_LATENCY = 2;
  localparam int RESULT_LATENCY = 2 + STAGES + TRACEBACK_LATENCY;
  localparam int OUT_DELAY = MLSE_LATENCY - RESULT_LATENCY;

  // Validity is decided one cycle after the FFE output and needs rst_n high
  // from one cycle before the ADC vector on.
  localparam int VALID_STAGES = MLSE_LATENCY - 2;
  localparam int RESET_RUN = INGRESS_LATENCY + FFE_LATENCY + 2;
  localparam int RUN_W = $clog2(RESET_RUN + 1);

  if (LANES % MLSE_BLOCK != 0 || LANES < MLSE_BLOCK || LANES > 7 * MLSE_BLOCK) begin : g_lanes_check
    $error("LANES must be a multiple of 32 from 32 to 224");
  end
  if (OUT_DELAY < 1) begin : g_latency_check
    $error("MLSE pipeline exceeds its latency budget");
  end
  if (STATES != MLSE_STATES && STATES != MLSE_WIDE_STATES) begin : g_states_check
    $error("STATES must be 4 or 8");
  end

  typedef logic [ENTRIES-1:0][Y_W-1:0] level_table_t;

  typedef struct packed {
    logic [MERGE_W-1:0]          merges;
    logic [LANES-1:0][SYM_W-1:0] sym;
    logic [LANES-1:0]            rel;
  } result_t;

  logic in_ok;

  assign in_ok = ffe_in.valid && csr.mlse_en;

  // ---------------------------------------------------------------------------
  // Settings pipeline
  // ---------------------------------------------------------------------------
  // Every stage loads the current value during rst_n, so the first vector
  // after reset sees settled settings.
  mlse_cfg_t [CFG_STAGES-1:0] cfg_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < CFG_STAGES; s++) begin
        cfg_pipe[s] <= csr.mlse_cfg;
      end
    end else begin
      cfg_pipe[0] <= csr.mlse_cfg;
      for (int s = 1; s < CFG_STAGES; s++) begin
        cfg_pipe[s] <= cfg_pipe[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  // These hold while the MLSE is disabled, so the chain behind them stops
  // toggling once it has flushed.
  logic         [      LANES-1:0][Y_W-1:0] in_y_q;
  logic         [MLSE_WARMUP-1:0][Y_W-1:0] in_tail_q;
  level_table_t                            in_table_q;
  mlse_cfg_t                               in_cfg_q;

  always_ff @(posedge clk) begin
    if (csr.mlse_en) begin
      in_y_q     <= ffe_in.y;
      in_tail_q  <= in_y_q[LANES-MLSE_WARMUP+:MLSE_WARMUP];
      in_table_q <= level.table_y;
      in_cfg_q   <= cfg_pipe[CFG_STAGES-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Block windows
  // ---------------------------------------------------------------------------
  // In the cycle after its capture the vector sits in in_y_q, the end of the
  // one before in in_tail_q and the next vector on ffe_in.
  logic [BLOCKS-1:0][MLSE_STEPS-1:0][Y_W-1:0] window;

  for (genvar b = 0; b < BLOCKS; b++) begin : g_window
    for (genvar j = 0; j < MLSE_STEPS; j++) begin : g_step
      localparam int POSITION = MLSE_BLOCK * b - MLSE_WARMUP + j;

      if (POSITION < 0) begin : g_before
        assign window[b][j] = in_tail_q[POSITION+MLSE_WARMUP];
      end else if (POSITION < LANES) begin : g_own
        assign window[b][j] = in_y_q[POSITION];
      end else begin : g_after
        assign window[b][j] = ffe_in.y[POSITION-LANES];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Settings travelling with the vector
  // ---------------------------------------------------------------------------
  // Branch metric group g of a vector is computed g cycles after the block
  // wait, and ACS stage k one cycle after group k.
  logic [STAGES-1:1][      ENTRIES-1:0][Y_W-1:0] table_travel_q;
  logic [STAGES-1:1][ MLSE_SHIFT_W-1:0]          shift_travel_q;
  logic [STAGES-1:0][MLSE_MARGIN_W-1:0]          margin_travel_q;

  always_ff @(posedge clk) begin
    table_travel_q[1]  <= in_table_q;
    shift_travel_q[1]  <= in_cfg_q.bm_shift;
    margin_travel_q[0] <= in_cfg_q.margin;
    for (int g = 2; g < STAGES; g++) begin
      table_travel_q[g] <= table_travel_q[g-1];
      shift_travel_q[g] <= shift_travel_q[g-1];
    end
    for (int k = 1; k < STAGES; k++) begin
      margin_travel_q[k] <= margin_travel_q[k-1];
    end
  end

  logic [STAGES-1:0][     ENTRIES-1:0][Y_W-1:0] group_table;
  logic [STAGES-1:0][MLSE_SHIFT_W-1:0]          group_shift;

  assign group_table = {table_travel_q, in_table_q};
  assign group_shift = {shift_travel_q, in_cfg_q.bm_shift};

  // ---------------------------------------------------------------------------
  // Blocks
  // ---------------------------------------------------------------------------
  logic [BLOCKS-1:0][MLSE_BLOCK-1:0][SYM_W-1:0] block_sym;
  logic [BLOCKS-1:0][MLSE_BLOCK-1:0]            block_rel;
  logic [BLOCKS-1:0]                            block_merge;

  // A four-state block gets no parameter, so the lane simulations can link
  // a prebuilt block library in its place.
  for (genvar b = 0; b < BLOCKS; b++) begin : g_block
    if (STATES == MLSE_STATES) begin : g_body
      dm_mlse_block u_block (
          .clk         (clk),
          .load        (csr.mlse_en),
          .window      (window[b]),
          .group_table (group_table),
          .group_shift (group_shift),
          .stage_margin(margin_travel_q),
          .sym         (block_sym[b]),
          .rel         (block_rel[b]),
          .merge       (block_merge[b])
      );
    end else begin : g_body
      dm_mlse_block #(
          .STATES(STATES)
      ) u_block (
          .clk         (clk),
          .load        (csr.mlse_en),
          .window      (window[b]),
          .group_table (group_table),
          .group_shift (group_shift),
          .stage_margin(margin_travel_q),
          .sym         (block_sym[b]),
          .rel         (block_rel[b]),
          .merge       (block_merge[b])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Validity
  // ---------------------------------------------------------------------------
  logic [       RUN_W-1:0] reset_run_q;
  logic                    ok_1_q;
  logic                    ok_2_q;
  logic                    start;
  logic [VALID_STAGES-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_run_q <= '0;
      ok_1_q      <= 1'b0;
      ok_2_q      <= 1'b0;
      valid_pipe  <= '0;
    end else begin
      if (reset_run_q != RUN_W'(RESET_RUN)) begin
        reset_run_q <= reset_run_q + 1'b1;
      end
      ok_1_q     <= in_ok;
      ok_2_q     <= ok_1_q;
      valid_pipe <= {valid_pipe[VALID_STAGES-2:0], start};
    end
  end

  // Vectors v - 1, v and v + 1 taken, with v + 1 on ffe_in now
  assign start = in_ok && ok_1_q && ok_2_q && reset_run_q == RUN_W'(RESET_RUN);

  // ---------------------------------------------------------------------------
  // Output delay
  // ---------------------------------------------------------------------------
  result_t                          result;
  result_t                          delay_q      [OUT_DELAY-1];
  logic                             out_valid_q;
  logic    [  LANES-1:0][SYM_W-1:0] out_sym_q;
  logic    [  LANES-1:0]            out_rel_q;
  logic    [MERGE_W-1:0]            out_merges_q;

  always_comb begin
    int merge_count;
    merge_count = 0;
    for (int b = 0; b < BLOCKS; b++) begin
      merge_count += int'(block_merge[b]);
    end
    result.merges = MERGE_W'(merge_count);
    result.sym    = block_sym;
    result.rel    = block_rel;
  end

  always_ff @(posedge clk) begin
    delay_q[0] <= result;
    for (int d = 1; d < OUT_DELAY - 1; d++) begin
      delay_q[d] <= delay_q[d-1];
    end
  end

  // A vector that is not decided leaves as zeros.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_sym_q    <= '0;
      out_rel_q    <= '0;
      out_merges_q <= '0;
    end else if (valid_pipe[VALID_STAGES-1]) begin
      out_valid_q  <= 1'b1;
      out_sym_q    <= delay_q[OUT_DELAY-2].sym;
      out_rel_q    <= delay_q[OUT_DELAY-2].rel;
      out_merges_q <= delay_q[OUT_DELAY-2].merges;
    end else begin
      out_valid_q  <= 1'b0;
      out_sym_q    <= '0;
      out_rel_q    <= '0;
      out_merges_q <= '0;
    end
  end

  assign mlse_out.valid = out_valid_q;
  assign mlse_out.mlse  = 1'b1;
  assign mlse_out.y     = '0;
  assign mlse_out.sym   = out_sym_q;
  assign mlse_out.rel   = out_rel_q;
  assign merges         = out_merges_q;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // They count the vector on mlse_out at the edge that ends its cycle. A
  // clear at the same edge wins.
  logic [COUNT_W-1:0] merges_q;
  logic [COUNT_W-1:0] vectors_q;
  logic [  COUNT_W:0] merges_sum;

  assign merges_sum = {1'b0, merges_q} + (COUNT_W + 1)'(out_merges_q);

  always_ff @(posedge clk) begin
    if (!rst_n || csr.mlse_clear) begin
      merges_q  <= '0;
      vectors_q <= '0;
    end else if (out_valid_q) begin
      merges_q <= merges_sum[COUNT_W] ? '1 : merges_sum[COUNT_W-1:0];
      if (vectors_q != '1) begin
        vectors_q <= vectors_q + 1'b1;
      end
    end
  end

  assign csr.mlse_merges  = merges_q;
  assign csr.mlse_vectors = vectors_q;

endmodule
