// =============================================================================
// tb_tx_encoder.sv : transmit encoder against a serial model
// =============================================================================

// ---------------------------------------------------------------------------
// Two widths
// ---------------------------------------------------------------------------
// The narrow bench takes LANES, which the reduced-width runs set. The full
// width runs beside it in every build, because it takes under a second.
module tb_tx_encoder #(
    parameter int LANES = 32,
    parameter int FULL_LANES = dm_pkg::LANE_WIDTH_DEFAULT
);

  logic narrow_done;
  logic full_done;

  tb_tx_encoder_bench #(.LANES(LANES)) u_narrow (.done(narrow_done));
  tb_tx_encoder_bench #(.LANES(FULL_LANES)) u_full (.done(full_done));

  initial begin
    wait (narrow_done && full_done);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// ---------------------------------------------------------------------------
// One width
// ---------------------------------------------------------------------------
module tb_tx_encoder_bench #(
    parameter int LANES = 32
) (
    output logic done
);

  import dm_tx_pkg::*;

  // ---------------------------------------------------------------------------
  // Timing and limits
  // ---------------------------------------------------------------------------
  localparam int BITS = SYM_W * LANES;
  localparam int CYCLES = 12000;
  localparam int WATCHDOG = CYCLES + 500;
  localparam int HIST = CYCLES + 16;
  localparam int SYM_LAG = 4;  // slot on slot_if in v + 1, symbols in v + 5
  localparam int CHECK_FROM = 1;
  localparam int SETTINGS_FROM = 50;  // PRBS from the reset seed until then
  localparam logic [PRBS_ORDER-1:0] SEED_RESET = 31'h7FFF_FFFF;
  localparam logic [TX_PATTERN_W-1:0] PATTERN_RESET = 64'hE4E4_E4E4_E4E4_E4E4;

  // From the all-ones seed the recurrence gives 28 zeros and then three ones
  localparam logic [PRBS_ORDER-1:0] FIRST_BITS_RESET = 31'h7000_0000;

  // Reset windows, first cycle and length
  localparam int RESET_COUNT = 4;
  localparam int RESET_START[RESET_COUNT] = '{0, 3100, 6400, 9700};
  localparam int RESET_LEN[RESET_COUNT] = '{4, 4, 9, 30};

  // Coverage floors
  localparam int MIN_CHECKED = 5000;
  localparam int MIN_PRBS_LOADS = 40;
  localparam int MIN_SWITCH_LOADS = 10;
  localparam int MIN_PRBS_STEPS = 1000;
  localparam int MIN_CARRIES = 1000;
  localparam int MIN_HELD = 30;
  localparam int MIN_MIXED = 30;
  localparam int MIN_FILLS = 200;
  localparam int MIN_DISCARDS = 10;
  localparam int MIN_GAPS = 20;
  localparam int MIN_RESET_SEEDS = 1;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  typedef logic [LANES-1:0][SYM_W-1:0] symbols_t;

  logic clk;
  logic rst_n;

  dm_tx_csr_if csr ();
  dm_tx_slot_if #(.LANES(LANES)) slot ();
  dm_tx_sym_if #(.LANES(LANES)) encoded ();

  dm_tx_encoder #(
      .LANES(LANES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .slot (slot),
      .sym  (encoded)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Fields of the register file that the encoder does not read
  initial begin
    csr.source    = TX_SOURCE_STREAM;
    csr.precode   = 1'b0;
    csr.ffe_set   = '0;
    csr.pd_table  = '0;
    csr.underflow = 1'b0;
    csr.started   = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // History and expected symbols by cycle
  // ---------------------------------------------------------------------------
  logic                        run_hist                    [HIST];
  logic                        slot_due                    [HIST];
  symbols_t                    slot_sym                    [HIST];
  logic                        slot_precode                [HIST];

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  logic       [PRBS_ORDER-1:0] lfsr;  // bit j is b[k-31+j]
  logic                        prbs_before;
  logic       [     SYM_W-1:0] carry;
  logic                        lane_enable;
  int                          gap_left;
  tx_source_e                  source_now;
  logic                        precode_now;
  logic                        skipped;
  logic                        last_precode;

  int                          cycle;
  int                          checked;
  int                          prbs_loads;
  int                          switch_loads;
  int                          prbs_steps;
  int                          carries;
  int                          held_carries;
  int                          mixed_carries;
  int                          fills;
  int                          discards;
  int                          gaps;
  int                          reset_seeds;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic bit reset_low(input int at);
    if (at < 0) return 1'b1;
    for (int i = 0; i < RESET_COUNT; i++) begin
      if (at >= RESET_START[i] && at < RESET_START[i] + RESET_LEN[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic logic [SYM_W-1:0] level_of(input logic [1:0] pair);
    case (pair)
      2'b00:   return 2'd0;
      2'b01:   return 2'd1;
      2'b11:   return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic logic [PRBS_ORDER-1:0] random_seed();
    logic [PRBS_ORDER-1:0] seed;
    do seed = PRBS_ORDER'($urandom); while (seed == '0);
    return seed;
  endfunction

  // ---------------------------------------------------------------------------
  // Model of the slot presented in one cycle
  // ---------------------------------------------------------------------------
  // The generator runs bit by bit: the next bit is b[k-31] xor b[k-28].
  task automatic model_slot(input int at);
    logic     [ BITS-1:0] bits;
    symbols_t             sent;
    logic     [SYM_W-1:0] level;
    logic                 next_bit;

    slot_due[at+SYM_LAG] = slot.valid;
    if (!slot.valid) return;

    case (slot.source)
      TX_SOURCE_STREAM: begin
        if (slot.fill) begin
          for (int i = 0; i < BITS; i++) bits[i] = csr.pattern[i%TX_PATTERN_W];
          fills++;
        end else begin
          bits = slot.data;
        end
      end
      TX_SOURCE_PRBS: begin
        if (!prbs_before) begin
          lfsr = csr.seed;
          prbs_loads++;
          if (!skipped) switch_loads++;
        end else begin
          prbs_steps++;
        end
        for (int i = 0; i < BITS; i++) begin
          next_bit = lfsr[0] ^ lfsr[3];
          bits[i]  = next_bit;
          lfsr     = {next_bit, lfsr[PRBS_ORDER-1:1]};
        end
        if (!prbs_before && csr.seed == SEED_RESET) begin
          if (bits[PRBS_ORDER-1:0] != FIRST_BITS_RESET) begin
            $fatal(1, "model: first bits from the reset seed are %h", bits[PRBS_ORDER-1:0]);
          end
          reset_seeds++;
        end
      end
      default: begin
        for (int i = 0; i < BITS; i++) bits[i] = csr.pattern[i%TX_PATTERN_W];
      end
    endcase

    if (slot.precode && carry != '0) begin
      carries++;
      if (skipped) held_carries++;
      if (!last_precode) mixed_carries++;
    end

    for (int p = 0; p < LANES; p++) begin
      level = level_of({bits[2*p+1], bits[2*p]});
      if (slot.precode) level = level - carry;
      sent[p] = level;
      carry   = level;
    end
    slot_sym[at+SYM_LAG] = sent;
    slot_precode[at+SYM_LAG] = slot.precode;
  endtask

  // End of cycle: the slot, then the running state of this cycle
  task automatic model_cycle(input int at);
    logic prbs_slot;
    prbs_slot = slot.valid && slot.source == TX_SOURCE_PRBS;
    model_slot(at);

    if (slot.valid) begin
      skipped      = 1'b0;
      last_precode = slot.precode;
    end else begin
      skipped = 1'b1;
    end
    prbs_before = prbs_slot;

    if (!csr.run) begin
      carry       = '0;
      prbs_before = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drive the inputs of one cycle
  // ---------------------------------------------------------------------------
  task automatic drive(input int at);
    logic            reset;
    logic            run;
    logic            valid;
    logic [BITS-1:0] data;
    int              choice;

    reset = reset_low(at);

    // lane enable with gaps of one to twenty cycles
    if (gap_left > 0) begin
      gap_left--;
      lane_enable = gap_left == 0;
    end else if ($urandom_range(0, 249) == 0) begin
      gap_left    = $urandom_range(0, 3) == 0 ? 1 : pick(1, 20);
      lane_enable = 1'b0;
      gaps++;
    end
    run = lane_enable && !reset;
    run_hist[at] = run;

    // source and precoding of the slot, applied as the register file would
    if (at >= SETTINGS_FROM && $urandom_range(0, 59) == 0) begin
      choice = $urandom_range(0, 3);
      case (choice)
        0:       source_now = TX_SOURCE_STREAM;
        1:       source_now = TX_SOURCE_PATTERN;
        default: source_now = TX_SOURCE_PRBS;
      endcase
    end
    if ($urandom_range(0, 39) == 0) precode_now = !precode_now;

    // slot of the previous cycle, valid only if the lane ran then
    valid = at > 0 && run_hist[at-1];
    if (source_now == TX_SOURCE_STREAM && $urandom_range(0, 9) == 0) valid = 1'b0;
    for (int i = 0; i < BITS; i += 32) data[i+:32] = $urandom;

    rst_n        <= !reset;
    csr.run      <= run;
    slot.valid   <= valid;
    slot.source  <= valid ? source_now : tx_source_e'($urandom_range(0, 2));
    slot.fill    <= source_now == TX_SOURCE_STREAM ? $urandom_range(0, 4) == 0 : 1'b0;
    slot.precode <= valid ? precode_now : 1'($urandom);
    slot.data    <= data;
    if ($urandom_range(0, 39) == 0) csr.pattern <= {$urandom, $urandom};
    if (at >= SETTINGS_FROM && $urandom_range(0, 29) == 0) csr.seed <= random_seed();
  endtask

  // ---------------------------------------------------------------------------
  // Checks of one cycle
  // ---------------------------------------------------------------------------
  task automatic check(input int at);
    logic expected;
    logic ran;
    if (at < CHECK_FROM) return;

    ran = 1'b1;
    for (int k = at - SYM_LAG; k < at; k++) begin
      if (k < 0 || !run_hist[k]) ran = 1'b0;
    end
    expected = slot_due[at] && ran;
    if (slot_due[at] && !ran) discards++;

    if (encoded.valid !== expected) begin
      $fatal(1, "LANES=%0d cycle %0d: valid expected %0b seen %0b", LANES, at, expected,
             encoded.valid);
    end
    if (expected) begin
      checked++;
      if (encoded.sym !== slot_sym[at]) begin
        $display("precode %0b", slot_precode[at]);
        $fatal(1, "LANES=%0d cycle %0d: symbols expected %h seen %h", LANES, at, slot_sym[at],
               encoded.sym);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  initial begin
    done          = 1'b0;
    cycle         = 0;
    checked       = 0;
    prbs_loads    = 0;
    switch_loads  = 0;
    prbs_steps    = 0;
    carries       = 0;
    held_carries  = 0;
    mixed_carries = 0;
    fills         = 0;
    discards      = 0;
    gaps          = 0;
    reset_seeds   = 0;
    lfsr          = '0;
    prbs_before   = 1'b0;
    carry         = '0;
    lane_enable   = 1'b1;
    gap_left      = 0;
    source_now    = TX_SOURCE_PRBS;
    precode_now   = 1'b0;
    skipped       = 1'b0;
    last_precode  = 1'b1;
    csr.pattern   = PATTERN_RESET;
    csr.seed      = SEED_RESET;
    for (int k = 0; k < HIST; k++) begin
      run_hist[k] = 1'b0;
      slot_due[k] = 1'b0;
    end
    drive(0);
    while (cycle < CYCLES) begin
      @(posedge clk);
      check(cycle);
      model_cycle(cycle);
      cycle++;
      drive(cycle);
    end

    // coverage floors
    $display("tb_tx_encoder LANES=%0d: checked %0d, PRBS loads %0d, steps %0d", LANES, checked,
             prbs_loads, prbs_steps);
    $display("tb_tx_encoder LANES=%0d: PRBS loads on a source switch %0d, from the reset seed %0d",
             LANES, switch_loads, reset_seeds);
    $display("tb_tx_encoder LANES=%0d: carries %0d, across a gap %0d, from unprecoded %0d", LANES,
             carries, held_carries, mixed_carries);
    $display("tb_tx_encoder LANES=%0d: fills %0d, run gaps %0d, discarded slots %0d", LANES, fills,
             gaps, discards);
    if (checked < MIN_CHECKED || prbs_loads < MIN_PRBS_LOADS || switch_loads < MIN_SWITCH_LOADS ||
        prbs_steps < MIN_PRBS_STEPS ||
        carries < MIN_CARRIES || held_carries < MIN_HELD || mixed_carries < MIN_MIXED ||
        fills < MIN_FILLS || discards < MIN_DISCARDS || gaps < MIN_GAPS ||
        reset_seeds < MIN_RESET_SEEDS) begin
      $fatal(1, "coverage below its floor at LANES=%0d", LANES);
    end
    done = 1'b1;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: LANES=%0d run did not finish in %0d cycles", LANES, WATCHDOG);
  end

endmodule
