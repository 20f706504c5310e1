// =============================================================================
// dm_mlse_table_formal.sv : one table and one setting per vector
// =============================================================================

module dm_mlse_table_formal
  import dm_pkg::*;
#(
    parameter  int LANES   = MLSE_BLOCK,
    parameter  int STATES  = MLSE_WIDE_STATES,
    localparam int ENTRIES = mlse_entries(STATES)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             ffe_valid,
    input logic      [  LANES-1:0][Y_W-1:0] ffe_y,
    input logic      [ENTRIES-1:0][Y_W-1:0] table_y,
    input mlse_cfg_t                        mlse_cfg,
    input logic                             mlse_en,
    input logic                             mlse_clear
);

  localparam int BLOCKS = LANES / MLSE_BLOCK;
  localparam int STAGES = MLSE_STEPS / 2;
  localparam int MERGE_W = $clog2(BLOCKS + 1);

  // A setting of cycle c applies to the vector at the FFE output in cycle
  // c + CFG_DELAY, and a vector is decided only with rst_n high from
  // CFG_DELAY cycles before it reaches the FFE output.
  localparam int CFG_DELAY = INGRESS_LATENCY + FFE_LATENCY + 1;

  // The ACS steps of stage k run on the vector taken k + 2 cycles earlier,
  // whose setting is CFG_DELAY cycles older still.
  localparam int DATA_DEPTH = STAGES + 3;
  localparam int CFG_DEPTH = STAGES + 2 + CFG_DELAY + 1;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  dm_ffe_if #(.LANES(LANES)) ffe ();
  dm_level_if #(.ENTRIES(ENTRIES)) level ();
  dm_csr_if csr ();
  dm_decision_if #(.LANES(LANES)) mlse_out ();

  logic [MERGE_W-1:0] merges;

  assign ffe.valid      = ffe_valid;
  assign ffe.y          = ffe_y;
  assign level.table_y  = table_y;
  assign csr.mlse_cfg   = mlse_cfg;
  assign csr.mlse_en    = mlse_en;
  assign csr.mlse_clear = mlse_clear;

  dm_mlse #(
      .LANES (LANES),
      .STATES(STATES)
  ) u_unit (
      .clk     (clk),
      .rst_n   (rst_n),
      .ffe_in  (ffe),
      .level   (level),
      .csr     (csr),
      .mlse_out(mlse_out),
      .merges  (merges)
  );

  // ---------------------------------------------------------------------------
  // Input history
  // ---------------------------------------------------------------------------
  // Entry d holds the input of d cycles ago, entry 0 the current one.
  logic      [DATA_DEPTH-1:0][ENTRIES-1:0][Y_W-1:0] table_at;
  logic      [DATA_DEPTH-1:0][  LANES-1:0][Y_W-1:0] y_at;
  mlse_cfg_t [ CFG_DEPTH-1:0]                       cfg_at;
  logic      [ CFG_DEPTH-1:0]                       taken_at;
  logic      [ CFG_DEPTH-1:0]                       run_at;

  logic      [DATA_DEPTH-1:1][ENTRIES-1:0][Y_W-1:0] table_q;
  logic      [DATA_DEPTH-1:1][  LANES-1:0][Y_W-1:0] y_q;
  mlse_cfg_t [ CFG_DEPTH-1:1]                       cfg_q;
  logic      [ CFG_DEPTH-1:1]                       taken_q;
  logic      [ CFG_DEPTH-1:1]                       run_q;

  always_ff @(posedge clk) begin
    table_q <= {table_q[DATA_DEPTH-2:1], table_y};
    y_q     <= {y_q[DATA_DEPTH-2:1], ffe_y};
    cfg_q   <= {cfg_q[CFG_DEPTH-2:1], mlse_cfg};
    taken_q <= {taken_q[CFG_DEPTH-2:1], ffe_valid && mlse_en};
    run_q   <= {run_q[CFG_DEPTH-2:1], rst_n};
  end

  assign table_at = {table_q, table_y};
  assign y_at     = {y_q, ffe_y};
  assign cfg_at   = {cfg_q, mlse_cfg};
  assign taken_at = {taken_q, ffe_valid && mlse_en};
  assign run_at   = {run_q, rst_n};

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic [$clog2(CFG_DEPTH+1)-1:0] age_q = '0;

  always_ff @(posedge clk) begin
    if (int'(age_q) < CFG_DEPTH) begin
      age_q <= age_q + 1'b1;
    end
  end

  always_comb begin
    if (age_q == '0) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A vector taken d cycles ago is decided when the vectors before and after
  // it were taken too and rst_n has been high since CFG_DELAY cycles before
  // it. Stage k forms the branch metrics of the vector taken k + 1 cycles
  // ago and runs its ACS steps one cycle later. Every stage of every block
  // must then use the table that came with the vector, the y of its own
  // window positions and the setting that applies to the vector.
  function automatic logic decided(input int d);
    logic result;
    result = int'(age_q) >= d + 1 + CFG_DELAY && taken_at[d+1] && taken_at[d] && taken_at[d-1];
    for (int c = 0; c <= d + CFG_DELAY; c++) begin
      result &= run_at[c];
    end
    return result;
  endfunction

  for (genvar b = 0; b < BLOCKS; b++) begin : g_block
    for (genvar k = 0; k < STAGES; k++) begin : g_stage
      localparam int FIRST = MLSE_BLOCK * b - MLSE_WARMUP + 2 * k;

      logic [1:0][Y_W-1:0] expect_y;

      // Window position q of the vector taken k + 1 cycles ago
      for (genvar s = 0; s < 2; s++) begin : g_step
        localparam int POSITION = FIRST + s;

        if (POSITION < 0) begin : g_before
          assign expect_y[s] = y_at[k+2][POSITION+LANES];
        end else if (POSITION < LANES) begin : g_own
          assign expect_y[s] = y_at[k+1][POSITION];
        end else begin : g_after
          assign expect_y[s] = y_at[k][POSITION-LANES];
        end
      end

      always_comb begin
        if (decided(k + 1)) begin
          assert (u_unit.g_block[b].g_body.u_block.g_stage[k].u_stage.table_y == table_at[k+1]);
          assert (u_unit.g_block[b].g_body.u_block.g_stage[k].u_stage.y == expect_y);
          assert (u_unit.g_block[b].g_body.u_block.g_stage[k].u_stage.shift ==
                  cfg_at[k+1+CFG_DELAY].bm_shift);
        end
        if (decided(k + 2)) begin
          assert (u_unit.g_block[b].g_body.u_block.g_stage[k].u_stage.margin ==
                  cfg_at[k+2+CFG_DELAY].margin);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Induction strengthening
  // ---------------------------------------------------------------------------
  // The settings pipeline and the y waiting in each step chain hold the
  // values of their own cycle and vector, which keeps the induction short.
  for (genvar s = 0; s < CFG_DELAY; s++) begin : g_cfg_stage
    always_comb begin
      logic shifted;
      shifted = int'(age_q) > s + 1;
      for (int c = 1; c <= s; c++) begin
        shifted &= run_at[c];
      end
      if (shifted) begin
        assert (u_unit.cfg_pipe[s] == cfg_at[s+1]);
      end
    end
  end

  for (genvar b = 0; b < BLOCKS; b++) begin : g_chain
    for (genvar j = 4; j < MLSE_STEPS; j++) begin : g_step
      localparam int GROUP = j / 2;
      localparam int POSITION = MLSE_BLOCK * b - MLSE_WARMUP + j;

      // Entry d of the chain holds step j of the vector taken d + 2 cycles ago
      for (genvar d = 0; d < GROUP - 1; d++) begin : g_wait
        logic [Y_W-1:0] expect_y;

        if (POSITION < 0) begin : g_before
          assign expect_y = y_at[d+3][POSITION+LANES];
        end else if (POSITION < LANES) begin : g_own
          assign expect_y = y_at[d+2][POSITION];
        end else begin : g_after
          assign expect_y = y_at[d+1][POSITION-LANES];
        end

        always_comb begin
          if (decided(d + 2)) begin
            assert (u_unit.g_block[b].g_body.u_block.g_step[j].g_travel.travel_q[d] == expect_y);
          end
        end
      end
    end
  end

endmodule
