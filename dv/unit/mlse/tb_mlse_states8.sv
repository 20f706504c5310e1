// =============================================================================
// tb_mlse_states8.sv : eight-state MLSE smoke run on a clean channel
// =============================================================================
module tb_mlse_states8 #(
    parameter int LANES = 64
);

  import dm_pkg::*;

  localparam int STATES = MLSE_WIDE_STATES;
  localparam int ENTRIES = MLSE_WIDE_ENTRIES;
  localparam int HALF_PERIOD = 1;
  localparam int PHASE_CYCLES = 2_000;
  localparam int QUIET_CYCLES = 80;
  localparam int HISTORY = 128;

  // Channel per phase: y = SCALE * (16 lev(a) + ALPHA4 * lev(a') + BETA * lev(a'')).
  // The 64 levels are distinct, so a clean channel has exactly one path of
  // metric zero and the decisions must equal the sent symbols.
  localparam int PHASES = 3;
  localparam int SCALE[PHASES] = '{8, 8, 6};
  localparam int ALPHA4[PHASES] = '{4, 4, 5};
  localparam int BETA[PHASES] = '{1, -1, 2};

  function automatic int level_of(input int symbol);
    return 2 * symbol - 3;
  endfunction

  function automatic int expected_y(input int phase, input int a, input int a1, input int a2);
    return SCALE[phase] *
        (16 * level_of(a) + ALPHA4[phase] * level_of(a1) + BETA[phase] * level_of(a2));
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b1;
  logic rst_n = 1'b0;
  logic [ENTRIES-1:0][Y_W-1:0] table_wide;
  logic [$clog2(LANES / MLSE_BLOCK + 1)-1:0] merge_count;

  dm_ffe_if #(.LANES(LANES)) ffe_in ();
  dm_level_if level ();
  dm_csr_if csr ();
  dm_decision_if #(.LANES(LANES)) mlse_out ();

  dm_mlse #(
      .LANES (LANES),
      .STATES(STATES)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ffe_in    (ffe_in),
      .level     (level),
      .csr       (csr),
      .mlse_out  (mlse_out),
      .merges    (merge_count),
      .table_wide(table_wide)
  );

  always #(HALF_PERIOD) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus and check, between clock edges
  // ---------------------------------------------------------------------------
  int                          phase = 0;
  int                          phase_cycle = 0;
  int                          cycle = 0;
  int                          seed = 1;
  int                          older = 0;
  int                          old = 0;
  int                          checked = 0;
  int                          errors = 0;
  logic [LANES-1:0][SYM_W-1:0] sent            [HISTORY];
  logic [LANES-1:0][  Y_W-1:0] y_next;
  logic [LANES-1:0][SYM_W-1:0] sym_next;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_mlse_states8: seed %0d, %0d phases of %0d cycles, %0d lanes", seed, PHASES,
             PHASE_CYCLES, LANES);
  end

  always @(negedge clk) begin
    logic running;

    // Compare the vector leaving now with the one sent MLSE_LATENCY cycles ago
    if (rst_n && mlse_out.valid) begin
      if (mlse_out.sym !== sent[(cycle-MLSE_LATENCY)%HISTORY] || mlse_out.rel !== '1) begin
        errors++;
        if (errors <= 5) $display("cycle %0d: decisions differ from the sent symbols", cycle);
      end
      checked++;
    end

    // Phase control: reset and quiet at the start of each phase
    running = phase_cycle >= QUIET_CYCLES;
    rst_n                 <= phase_cycle >= 4;
    ffe_in.valid          <= running;
    csr.mlse_en           <= running;
    csr.mlse_clear        <= 1'b0;
    csr.mlse_cfg.margin   <= '0;
    csr.mlse_cfg.bm_shift <= MLSE_SHIFT_W'(3);
    level.table_y         <= '0;

    for (int i = 0; i < ENTRIES; i++) begin
      table_wide[i] <= Y_W'(expected_y(phase, i / 16, (i / 4) % 4, i % 4));
    end

    for (int p = 0; p < LANES; p++) begin
      int symbol;
      symbol = $urandom_range(3);
      sym_next[p] = SYM_W'(symbol);
      y_next[p] = Y_W'(expected_y(phase, symbol, old, older));
      older = old;
      old = symbol;
    end
    ffe_in.y <= y_next;
    sent[cycle%HISTORY] <= sym_next;

    cycle++;
    phase_cycle++;
    if (phase_cycle == PHASE_CYCLES) begin
      phase++;
      phase_cycle = 0;
      if (phase == PHASES) begin
        $display("tb_mlse_states8: %0d vectors checked, %0d differ, %0d merge events", checked,
                 errors, csr.mlse_merges);
        if (errors == 0 && checked > PHASES * (PHASE_CYCLES - QUIET_CYCLES - MLSE_LATENCY - 4)) begin
          $display("TEST PASSED");
        end else begin
          $display("TEST FAILED");
        end
        $finish;
      end
    end
  end

endmodule
