// =============================================================================
// tb_decoder.sv : decoder and PRBS31 checker against a model
// =============================================================================

module tb_decoder #(
    parameter int LANES = 32
);

  import dm_pkg::*;

  // ---------------------------------------------------------------------------
  // Timing and limits
  // ---------------------------------------------------------------------------
  localparam int BITS = SYM_W * LANES;
  localparam int CYCLES = 14000;
  localparam int WATCHDOG = CYCLES + 500;
  localparam int HIST = CYCLES + 128;
  localparam int LATE_AT = 60;
  localparam int BEAT_AT = 62;
  localparam int LOCK_AT = 66;
  localparam int COUNT_AT = 67;
  localparam int BEAT_LAG = BEAT_AT - LATE_AT;
  localparam int LOCK_LAG = LOCK_AT - LATE_AT;
  localparam int COUNT_LAG = COUNT_AT - LATE_AT;
  localparam int CFG_LAG = LATE_AT + 1;
  localparam int CHECK_FROM = 2;
  localparam int RANDOM_UNTIL = 1500;
  localparam int NOISE_START = 7000;
  localparam int NOISE_STOP = 7300;
  localparam logic [PRBS_ORDER-1:0] TX_SEED = 31'h2A5F_0C3D;
  localparam longint COUNT_MAX = (64'd1 << COUNT_W) - 1;

  // Counter saturation window: clean and locked first, then both counters
  // loaded below their limit and driven across it, then cleared
  localparam int SATURATE_START = 10600;
  localparam int PRELOAD_AT = SATURATE_START + 100;
  localparam int SATURATE_CLEAR_AT = PRELOAD_AT + 80;
  localparam int SATURATE_END = PRELOAD_AT + 150;
  localparam int SATURATE_ERRORS = 2;
  localparam longint BEATS_PRELOAD = COUNT_MAX - 6;
  localparam longint ERRORS_PRELOAD = COUNT_MAX - 40;
  localparam int MIN_SATURATED = 20;

  // Reset windows, first cycle and length
  localparam int RESET_COUNT = 5;
  localparam int RESET_START[RESET_COUNT] = '{0, 3000, 6000, 9500, 12000};
  localparam int RESET_LEN[RESET_COUNT] = '{4, 10, 1, 80, 3};

  // All-zero windows after one reset: zeros on a cleared history, the
  // sequence with its third vector ending in a 1 and 30 zeros, and zeros
  // again while locked, first with BURST at 0 and then at ZERO_BURST
  localparam int ZERO_RESET = 2;
  localparam int ZERO_START = RESET_START[ZERO_RESET] + RESET_LEN[ZERO_RESET] + LATE_AT;
  localparam int ZERO_VECTORS = 150;
  localparam int SEED_AT = ZERO_START + ZERO_VECTORS + 2;
  localparam logic [PRBS_ORDER-1:0] SEED_STATE = 31'h4000_0000;
  localparam int HELD_START = SEED_AT + 41;
  localparam int HELD_VECTORS = 40;
  localparam int HOLD_VECTORS = 8;
  localparam int HELD_END = HELD_START + HELD_VECTORS;
  localparam int ZERO_END = HELD_END + 3;
  localparam int ZERO_BURST = BITS / 4;

  // Coverage floors
  localparam int MIN_LOCKS = 8;
  localparam int MIN_BURST = 3;
  localparam int MIN_BELOW = 3;
  localparam int MIN_EN_UNLOCKS = 3;
  localparam int MIN_CLEARS = 3;
  localparam int MIN_RESET_LOCK = 2;
  localparam int MIN_FIRSTS = 2;
  localparam int MIN_ERRORS = 100;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  dm_decision_if #(.LANES(LANES)) late_tap ();
  dm_csr_if csr ();
  dm_beat_if #(.LANES(LANES)) beat ();

  dm_decoder #(
      .LANES(LANES)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .late_tap(late_tap),
      .csr     (csr),
      .beat    (beat)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus history and expected outputs by cycle
  // ---------------------------------------------------------------------------
  decoder_cfg_t                             cfg_hist                      [HIST];
  logic                                     clear_hist                    [HIST];
  logic                                     valid_hist                    [HIST];
  logic                                     mlse_hist                     [HIST];
  logic         [     LANES-1:0][SYM_W-1:0] sym_hist                      [HIST];
  logic         [     LANES-1:0]            rel_hist                      [HIST];

  logic                                     beat_due                      [HIST];
  logic                                     beat_mlse                     [HIST];
  logic         [      BITS-1:0]            beat_data                     [HIST];
  logic         [     LANES-1:0]            beat_rel                      [HIST];
  logic                                     lock_due                      [HIST];
  logic                                     lock_value                    [HIST];
  int                                       error_add                     [HIST];
  int                                       beat_add                      [HIST];

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  logic         [     SYM_W-1:0]            carry_sym;
  logic                                     carry_rel;
  logic         [PRBS_ORDER-1:0]            history;  // bit i is r[k-1-i]
  logic         [PRBS_ORDER-1:0]            reference;
  logic                                     locked;
  int                                       clean_run;
  logic                                     exp_lock;
  longint                                   exp_errors;
  longint                                   exp_beats;
  logic         [PRBS_ORDER-1:0]            tx_state;

  int                                       cycle;
  int                                       locks;
  int                                       burst_unlocks;
  int                                       below_burst;
  int                                       en_unlocks;
  int                                       clears;
  int                                       reset_locks;
  int                                       firsts;
  int                                       zero_vectors;
  int                                       seed_locks;
  int                                       held_counted;
  int                                       held_errors;
  int                                       held_unlocks;
  int                                       counted_errors;
  int                                       beats_saturated;
  int                                       errors_saturated;
  int                                       saturated_clears;
  logic                                     after_reset;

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

  function automatic bit reset_free(input int first, input int last);
    for (int at = first; at <= last; at++) begin
      if (reset_low(at)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  // Gray pair (MSB, LSB) of a level index
  function automatic logic [SYM_W-1:0] gray(input logic [SYM_W-1:0] level);
    return {level[1], level[1] ^ level[0]};
  endfunction

  function automatic logic [SYM_W-1:0] level_of(input logic [SYM_W-1:0] pair);
    return {pair[1], pair[1] ^ pair[0]};
  endfunction

  function automatic logic prbs_next(input logic [PRBS_ORDER-1:0] state);
    return state[PRBS_ORDER-1] ^ state[PRBS_TAP-1];
  endfunction

  // State the given number of bits earlier in the sequence
  function automatic logic [PRBS_ORDER-1:0] prbs_rewind(input logic [PRBS_ORDER-1:0] state,
                                                        input int steps);
    for (int i = 0; i < steps; i++) begin
      state = {state[0] ^ state[PRBS_TAP], state[PRBS_ORDER-1:1]};
    end
    return state;
  endfunction

  function automatic bit in_zero_run(input int at);
    return (at >= ZERO_START && at < ZERO_START + ZERO_VECTORS) ||
        (at >= HELD_START && at < HELD_END);
  endfunction

  // ---------------------------------------------------------------------------
  // Model of one vector at the late tap
  // ---------------------------------------------------------------------------
  task automatic model_reset();
    carry_sym = SYM_M3;
    carry_rel = 1'b1;
    history   = '0;
    reference = '0;
    locked    = 1'b0;
    clean_run = 0;
  endtask

  task automatic model_vector(input int at);
    decoder_cfg_t             cfg;
    logic         [ BITS-1:0] bits;
    logic         [LANES-1:0] rel;
    logic         [SYM_W-1:0] level;
    logic                     clean;
    int                       errors;
    cfg = cfg_hist[at-CFG_LAG];

    // precoding inverse and Gray decode
    for (int p = 0; p < LANES; p++) begin
      if (cfg.precode_en) begin
        level  = sym_hist[at][p] + carry_sym;
        rel[p] = rel_hist[at][p] & carry_rel;
      end else begin
        level  = sym_hist[at][p];
        rel[p] = rel_hist[at][p];
      end
      carry_sym        = sym_hist[at][p];
      carry_rel        = rel_hist[at][p];
      bits[2*p+:SYM_W] = gray(level);
    end
    if (after_reset && cfg.precode_en) firsts++;
    after_reset = 1'b0;
    beat_due[at+BEAT_LAG] = 1'b1;
    beat_mlse[at+BEAT_LAG] = mlse_hist[at];
    beat_data[at+BEAT_LAG] = bits;
    beat_rel[at+BEAT_LAG] = rel;

    // PRBS31 checker
    errors = 0;
    clean = 1'b1;
    for (int k = 0; k < BITS; k++) begin
      if (bits[k] != prbs_next(history)) clean = 1'b0;
      if (bits[k] != prbs_next(reference)) errors++;
      history   = {history[PRBS_ORDER-2:0], bits[k]};
      reference = {reference[PRBS_ORDER-2:0], prbs_next(reference)};
    end

    // an all-zero end state obeys the recurrence but is not the sequence
    if (history == '0) clean = 1'b0;

    if (!cfg.prbs_en) begin
      if (locked) en_unlocks++;
      locked    = 1'b0;
      clean_run = 0;
    end else if (locked) begin
      error_add[at+COUNT_LAG] = errors;
      beat_add[at+COUNT_LAG]  = 1;
      counted_errors += errors;
      if (bits == '0) begin
        held_counted++;
        held_errors += errors;
      end
      if (cfg.burst != 0 && errors >= int'(cfg.burst)) begin
        locked    = 1'b0;
        clean_run = 0;
        if (errors == int'(cfg.burst)) burst_unlocks++;
        if (bits == '0) held_unlocks++;
      end
      if (cfg.burst != 0 && errors + 1 == int'(cfg.burst)) below_burst++;
    end else begin
      clean_run = clean ? clean_run + 1 : 0;
      if (clean_run == PRBS_LOCK_BEATS) begin
        locked    = 1'b1;
        clean_run = 0;
        reference = history;
        locks++;
        if (at == SEED_AT && reference == SEED_STATE) seed_locks++;
      end
    end
    lock_due[at+LOCK_LAG]   = 1'b1;
    lock_value[at+LOCK_LAG] = locked;
  endtask

  // End of cycle: reset, the vector on the late tap and the status registers
  task automatic model_cycle(input int at);
    if (reset_low(at)) begin
      if (exp_lock) reset_locks++;
      model_reset();
      after_reset = 1'b1;
      for (int k = at + 1; k <= at + COUNT_LAG + 1; k++) begin
        beat_due[k]  = 1'b0;
        lock_due[k]  = 1'b0;
        error_add[k] = 0;
        beat_add[k]  = 0;
      end
      exp_lock   = 1'b0;
      exp_errors = 0;
      exp_beats  = 0;
      return;
    end
    if (valid_hist[at]) model_vector(at);
    if (lock_due[at+1]) exp_lock = lock_value[at+1];
    if (clear_hist[at]) begin
      if (exp_errors != 0 || exp_beats != 0) clears++;
      if (exp_errors == COUNT_MAX && exp_beats == COUNT_MAX) saturated_clears++;
      exp_errors = 0;
      exp_beats  = 0;
    end else begin
      exp_errors = exp_errors + longint'(error_add[at+1]);
      exp_beats  = exp_beats + longint'(beat_add[at+1]);
      if (exp_errors > COUNT_MAX) exp_errors = COUNT_MAX;
      if (exp_beats > COUNT_MAX) exp_beats = COUNT_MAX;
    end
    if (exp_beats == COUNT_MAX) beats_saturated++;
    if (exp_errors == COUNT_MAX) errors_saturated++;
  endtask

  // Both counter registers are written between clock edges, and the model
  // takes the same values. The bound checker's step assertions would see the
  // write as a jump, so assertions are off across the one edge that follows.
  task automatic preload_counters();
    @(negedge clk);
    $assertoff;
    dut.u_prbs.errors = COUNT_W'(ERRORS_PRELOAD);
    dut.u_prbs.beats  = COUNT_W'(BEATS_PRELOAD);
    exp_errors        = ERRORS_PRELOAD;
    exp_beats         = BEATS_PRELOAD;
  endtask

  // ---------------------------------------------------------------------------
  // Drive the inputs of one cycle
  // ---------------------------------------------------------------------------
  decoder_cfg_t cfg_now;

  function automatic logic [BITS-1:0] error_mask(input int count);
    logic [BITS-1:0] mask;
    int              placed;
    int              position;
    mask   = '0;
    placed = 0;
    while (placed < count && placed < BITS) begin
      position = pick(0, BITS - 1);
      if (!mask[position]) begin
        mask[position] = 1'b1;
        placed++;
      end
    end
    return mask;
  endfunction

  task automatic next_cfg(input int at);
    bit near_reset;
    if (at < RANDOM_UNTIL) begin
      if ($urandom_range(0, 9) == 0) cfg_now.precode_en = !cfg_now.precode_en;
      if ($urandom_range(0, 49) == 0) cfg_now.prbs_en = !cfg_now.prbs_en;
    end else begin
      if ($urandom_range(0, 59) == 0) cfg_now.precode_en = !cfg_now.precode_en;
      if (cfg_now.prbs_en && $urandom_range(0, 399) == 0) cfg_now.prbs_en = 1'b0;
      else if (!cfg_now.prbs_en && $urandom_range(0, 7) == 0) cfg_now.prbs_en = 1'b1;
      if ($urandom_range(0, 249) == 0) begin
        case ($urandom_range(
            0, 5
        ))
          0: cfg_now.burst = '0;
          1: cfg_now.burst = PRBS_BURST_W'(pick(1, 4));
          2: cfg_now.burst = PRBS_BURST_W'(BITS);
          3: cfg_now.burst = PRBS_BURST_W'(pick(BITS + 1, 2 ** PRBS_BURST_W - 1));
          default: cfg_now.burst = PRBS_BURST_W'(pick(1, BITS));
        endcase
      end
    end

    // precoding and checking on across the later resets, so the reset state is seen
    near_reset = 1'b0;
    for (int i = 1; i < RESET_COUNT; i++) begin
      if (at >= RESET_START[i] - CFG_LAG && at < RESET_START[i] + RESET_LEN[i] + LATE_AT) begin
        near_reset = 1'b1;
      end
    end
    if (near_reset) begin
      cfg_now.precode_en = 1'b1;
      cfg_now.prbs_en    = 1'b1;
    end

    // checking on through the zero windows, BURST set for the held zeros
    if (at + CFG_LAG >= ZERO_START && at + CFG_LAG < ZERO_END) begin
      cfg_now.prbs_en = 1'b1;
      if (at + CFG_LAG >= HELD_START + HOLD_VECTORS) cfg_now.burst = PRBS_BURST_W'(ZERO_BURST);
      else if (at + CFG_LAG >= HELD_START) cfg_now.burst = '0;
    end

    // checking on and no burst unlock through the saturation window
    if (at >= SATURATE_START - CFG_LAG && at < SATURATE_END) begin
      cfg_now.prbs_en = 1'b1;
      cfg_now.burst   = '0;
    end
  endtask

  function automatic bit in_saturation(input int at);
    return at >= SATURATE_START && at < SATURATE_END;
  endfunction

  task automatic drive(input int at);
    logic                                valid;
    logic         [LANES-1:0][SYM_W-1:0] sym;
    logic         [LANES-1:0]            rel;
    logic         [ BITS-1:0]            bits;
    logic         [SYM_W-1:0]            previous;
    decoder_cfg_t                        cfg_use;
    int                                  count;

    next_cfg(at);
    cfg_hist[at]   = cfg_now;
    clear_hist[at] = ($urandom_range(0, 299) == 0);
    if (in_saturation(at)) clear_hist[at] = (at == SATURATE_CLEAR_AT);

    // late tap, valid once sixty cycles run without reset
    valid = reset_free(at - LATE_AT, at - 1);
    for (int p = 0; p < LANES; p++) begin
      sym[p] = SYM_W'($urandom);
      rel[p] = ($urandom_range(0, 3) != 0);
    end
    if (valid && at >= RANDOM_UNTIL && !(at >= NOISE_START && at < NOISE_STOP)) begin
      cfg_use = cfg_hist[at-CFG_LAG];

      // PRBS31 bits, tdata bit 0 first
      if (at == SEED_AT - 2) tx_state = prbs_rewind(SEED_STATE, 3 * BITS);
      for (int k = 0; k < BITS; k++) begin
        bits[k]  = prbs_next(tx_state);
        tx_state = {tx_state[PRBS_ORDER-2:0], bits[k]};
      end
      if (at == SEED_AT && tx_state != SEED_STATE) begin
        $fatal(1, "seed vector ends in state %h, not %h", tx_state, SEED_STATE);
      end

      if (in_zero_run(at)) begin
        bits = '0;
        zero_vectors++;
      end

      // injected errors, some at the burst threshold
      count = 0;
      case ($urandom_range(
          0, 39
      ))
        0, 1, 2: count = pick(1, 3);
        3: count = int'(cfg_use.burst);
        4: count = int'(cfg_use.burst) - 1;
        5: count = BITS / 2;
        default: count = 0;
      endcase
      if (count < 0 || count > BITS) count = 0;
      if (in_saturation(at)) count = at >= PRELOAD_AT ? SATURATE_ERRORS : 0;
      if (at >= ZERO_START && at < ZERO_END) count = 0;
      bits = bits ^ error_mask(count);

      // precoder matched to the decoder state
      previous = carry_sym;
      for (int p = 0; p < LANES; p++) begin
        sym[p] = level_of(bits[2*p+:SYM_W]);
        if (cfg_use.precode_en) sym[p] = sym[p] - previous;
        previous = sym[p];
      end
    end
    valid_hist[at] = valid;
    mlse_hist[at]  = 1'($urandom);
    sym_hist[at]   = sym;
    rel_hist[at]   = rel;

    rst_n           <= !reset_low(at);
    csr.decoder_cfg <= cfg_now;
    csr.prbs_clear  <= clear_hist[at];
    late_tap.valid  <= valid;
    late_tap.mlse   <= mlse_hist[at];
    late_tap.y      <= '0;
    late_tap.sym    <= sym;
    late_tap.rel    <= rel;
  endtask

  // ---------------------------------------------------------------------------
  // Checks of one cycle
  // ---------------------------------------------------------------------------
  task automatic check(input int at);
    if (at < CHECK_FROM) return;

    // zero windows against the datasheet rule, apart from the model
    if (at >= ZERO_START && at < SEED_AT + LOCK_LAG &&
        (csr.prbs_locked !== 1'b0 || csr.prbs_errors !== '0 || csr.prbs_beats !== '0)) begin
      $fatal(1, "cycle %0d: zeros after reset, seen lock %0b errors %0d beats %0d", at,
             csr.prbs_locked, csr.prbs_errors, csr.prbs_beats);
    end
    if (at >= HELD_START + HOLD_VECTORS + LOCK_LAG && at < HELD_END + 2 + LOCK_LAG &&
        csr.prbs_locked !== 1'b0) begin
      $fatal(1, "cycle %0d: locked on zeros after the burst unlock", at);
    end
    if ((at == SEED_AT + LOCK_LAG || at == HELD_END + 2 + LOCK_LAG) && csr.prbs_locked !== 1'b1) begin
      $fatal(1, "cycle %0d: not locked after two clean vectors", at);
    end

    if (beat.valid !== beat_due[at]) begin
      $fatal(1, "beat cycle %0d: valid expected %0b seen %0b", at, beat_due[at], beat.valid);
    end
    if (beat_due[at]) begin
      if (beat.data !== beat_data[at] || beat.rel !== beat_rel[at] ||
          beat.mlse !== beat_mlse[at]) begin
        $display("late tap sym %h rel %h precode %0b", sym_hist[at-BEAT_LAG],
                 rel_hist[at-BEAT_LAG], cfg_hist[at-BEAT_LAG-CFG_LAG].precode_en);
        $fatal(1, "beat cycle %0d: expected data %h rel %h mlse %0b, seen data %h rel %h mlse %0b",
               at, beat_data[at], beat_rel[at], beat_mlse[at], beat.data, beat.rel, beat.mlse);
      end
    end
    if (csr.prbs_locked !== exp_lock) begin
      $fatal(1, "prbs_locked cycle %0d: expected %0b seen %0b (outcome of late tap cycle %0d)", at,
             exp_lock, csr.prbs_locked, at - LOCK_LAG);
    end
    if (csr.prbs_errors !== COUNT_W'(exp_errors) || csr.prbs_beats !== COUNT_W'(exp_beats)) begin
      $fatal(1, "prbs counters cycle %0d: expected errors %0d beats %0d, seen %0d %0d", at,
             exp_errors, exp_beats, csr.prbs_errors, csr.prbs_beats);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  initial begin
    cycle            = 0;
    locks            = 0;
    burst_unlocks    = 0;
    below_burst      = 0;
    en_unlocks       = 0;
    clears           = 0;
    reset_locks      = 0;
    firsts           = 0;
    zero_vectors     = 0;
    seed_locks       = 0;
    held_counted     = 0;
    held_errors      = 0;
    held_unlocks     = 0;
    counted_errors   = 0;
    beats_saturated  = 0;
    errors_saturated = 0;
    saturated_clears = 0;
    after_reset      = 1'b1;
    exp_lock         = 1'b0;
    exp_errors       = 0;
    exp_beats        = 0;
    tx_state         = TX_SEED;
    cfg_now          = '0;
    cfg_now.burst    = PRBS_BURST_W'(8);
    model_reset();
    for (int k = 0; k < HIST; k++) begin
      beat_due[k]  = 1'b0;
      lock_due[k]  = 1'b0;
      error_add[k] = 0;
      beat_add[k]  = 0;
    end
    drive(0);
    while (cycle < CYCLES) begin
      @(posedge clk);
      check(cycle);
      model_cycle(cycle);
      cycle++;
      drive(cycle);
      if (cycle == PRELOAD_AT) preload_counters();
      if (cycle == PRELOAD_AT + 1) begin
        @(negedge clk);
        $asserton;
      end
    end

    // coverage floors
    $display("tb_decoder: locks %0d, burst unlocks %0d, one below burst %0d, enable unlocks %0d",
             locks, burst_unlocks, below_burst, en_unlocks);
    $display("tb_decoder: clears %0d, resets while locked %0d, reset carries %0d, errors %0d",
             clears, reset_locks, firsts, counted_errors);
    $display("tb_decoder: cycles at the limit, beats %0d errors %0d, clears at the limit %0d",
             beats_saturated, errors_saturated, saturated_clears);
    $display("tb_decoder: zero vectors %0d, seed locks %0d, zeros checked %0d with %0d errors",
             zero_vectors, seed_locks, held_counted, held_errors);
    if (locks < MIN_LOCKS || burst_unlocks < MIN_BURST || below_burst < MIN_BELOW ||
        en_unlocks < MIN_EN_UNLOCKS || clears < MIN_CLEARS || reset_locks < MIN_RESET_LOCK ||
        firsts < MIN_FIRSTS || counted_errors < MIN_ERRORS ||
        beats_saturated < MIN_SATURATED || errors_saturated < MIN_SATURATED ||
        saturated_clears != 1) begin
      $fatal(1, "coverage below its floor");
    end
    if (zero_vectors != ZERO_VECTORS + HELD_VECTORS || seed_locks != 1 ||
        held_counted != HOLD_VECTORS + 1 || held_unlocks != 1 || held_errors < ZERO_BURST) begin
      $fatal(1, "zero windows not run as planned");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: run did not finish in %0d cycles", WATCHDOG);
  end

endmodule
