// =============================================================================
// tb_tx_predist.sv : transmit FFE and predistortion against a model
// =============================================================================

module tb_tx_predist #(
    parameter int LANES = 32
);

  import dm_tx_pkg::*;

  // ---------------------------------------------------------------------------
  // Timing and limits
  // ---------------------------------------------------------------------------
  localparam int CYCLES = 12000;
  localparam int WATCHDOG = CYCLES + 500;
  localparam int HIST = CYCLES + 16;

  // Cycle offsets from the slot: symbols, FFE set, y and table, code
  localparam int SYM_AT = 5;
  localparam int SET_AT = 6;
  localparam int Y_AT = 10;
  localparam int CODE_AT = 13;
  localparam int SET_LAG = SET_AT - SYM_AT;
  localparam int FFE_LAG = Y_AT - SYM_AT;
  localparam int PD_LAG = CODE_AT - Y_AT;

  localparam int Y_MAX = 511;
  localparam int Y_MIN = -512;
  localparam int CODE_MAX = 127;
  localparam int CODE_MIN = -128;
  localparam int POINT_MAX = 255;
  localparam int POINT_MIN = -256;
  localparam int LEVEL[4] = '{-3, -1, 1, 3};

  // Reset and stop windows, first cycle and length
  localparam int RESET_COUNT = 5;
  localparam int RESET_START[RESET_COUNT] = '{0, 2500, 5200, 8000, 10500};
  localparam int RESET_LEN[RESET_COUNT] = '{4, 1, 9, 3, 20};
  localparam int STOP_COUNT = 4;
  localparam int STOP_START[STOP_COUNT] = '{1500, 4100, 7000, 9300};
  localparam int STOP_LEN[STOP_COUNT] = '{1, 6, 2, 15};

  // The banks hold the identity table and the reset set up to PLAIN_UNTIL,
  // change in every cycle from EVERY_START to EVERY_STOP and in about one
  // cycle in five otherwise. Single-cycle stops fall from DROP_START to
  // DROP_STOP.
  localparam int PLAIN_UNTIL = 1000;
  localparam int EVERY_START = 3000;
  localparam int EVERY_STOP = 5000;
  localparam int DROP_START = 6000;
  localparam int DROP_STOP = 7500;
  localparam int CHANGE_PERCENT = 20;
  localparam int DROP_PERCENT = 3;

  // Coverage floors
  localparam int MIN_SEGMENT = 500;
  localparam int MIN_EDGE_FRACTION = 1000;
  localparam int MIN_CLIPPED = 1000;
  localparam int MIN_IDENTITY = 5000;
  localparam int MIN_CHANGES = 1000;
  localparam int MIN_CURSOR = 500;
  localparam int MIN_EXACT_Y = 20000;
  localparam int MIN_ABSENT = 200;

  // ---------------------------------------------------------------------------
  // Designs under test
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  dm_tx_csr_if csr ();
  dm_tx_sym_if #(.LANES(LANES)) sym ();
  dm_tx_y_if #(.LANES(LANES)) ffe_y ();
  dm_tx_y_if #(.LANES(LANES)) pd_y ();
  dm_tx_code_if #(.LANES(LANES)) code ();

  dm_tx_ffe #(
      .LANES(LANES)
  ) u_ffe (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .sym  (sym),
      .y    (ffe_y)
  );

  dm_tx_predist #(
      .LANES(LANES)
  ) u_predist (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .y    (pd_y),
      .code (code)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus history by cycle
  // ---------------------------------------------------------------------------
  logic                                    run_hist      [HIST];
  logic                                    sym_valid_hist[HIST];
  logic        [LANES-1:0][ SYM_W-1:0]     sym_hist      [HIST];
  tx_ffe_set_t                             set_hist      [HIST];
  logic                                    y_valid_hist  [HIST];
  logic        [LANES-1:0][TX_Y_W-1:0]     y_hist        [HIST];
  pd_table_t                               table_hist    [HIST];
  logic                                    identity_hist [HIST];

  tx_ffe_set_t                             set_now;
  pd_table_t                               table_now;
  logic                                    identity_now;

  // ---------------------------------------------------------------------------
  // Coverage counts
  // ---------------------------------------------------------------------------
  int                                      cycle;
  int                                      segment_hits  [PD_SEGMENTS];
  int                                      fraction_low;
  int                                      fraction_high;
  int                                      code_clip_high;
  int                                      code_clip_low;
  int                                      identity_checks;
  int                                      table_changes;
  int                                      cursor_hits   [TX_TAPS];
  int                                      y_exact;
  int                                      y_clip_high;
  int                                      y_clip_low;
  int                                      absent_neighbours;
  int                                      set_changes;
  int                                      code_slots;
  int                                      y_slots;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic bit reset_low(input int at);
    for (int i = 0; i < RESET_COUNT; i++) begin
      if (at >= RESET_START[i] && at < RESET_START[i] + RESET_LEN[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit stopped(input int at);
    for (int i = 0; i < STOP_COUNT; i++) begin
      if (at >= STOP_START[i] && at < STOP_START[i] + STOP_LEN[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic int clip(input int value, input int low, input int high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic int point(input pd_table_t table_in, input int i);
    return int'(signed'(table_in[i]));
  endfunction

  function automatic int tap(input tx_ffe_set_t set, input int k);
    return int'(signed'(set.coef[k]));
  endfunction

  function automatic bit run_span(input int first, input int last);
    for (int at = first; at <= last; at++) begin
      if (at < 0 || !run_hist[at]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Random banks
  // ---------------------------------------------------------------------------
  function automatic pd_table_t identity_table();
    pd_table_t table_out;
    for (int i = 0; i < PD_POINTS; i++) table_out[i] = PD_CODE_W'(-128 + 16 * i);
    return table_out;
  endfunction

  function automatic pd_table_t random_table(input int kind);
    pd_table_t table_out;
    int        value;
    int        ends[4];
    ends = '{POINT_MIN, POINT_MIN + 1, POINT_MAX - 1, POINT_MAX};
    value = pick(POINT_MIN, -100);
    for (int i = 0; i < PD_POINTS; i++) begin
      case (kind)
        0: value = pick(POINT_MIN, POINT_MAX);
        1: value = pick(0, 2) == 0 ? pick(POINT_MIN, POINT_MAX) : ends[pick(0, 3)];
        2: value = clip(value + pick(0, 40), POINT_MIN, POINT_MAX);
        default: value = clip(-128 + 16 * i + pick(-24, 24), POINT_MIN, POINT_MAX);
      endcase
      table_out[i] = PD_CODE_W'(value);
    end
    return table_out;
  endfunction

  function automatic tx_ffe_set_t reset_set();
    tx_ffe_set_t set;
    set         = '0;
    set.coef[0] = TX_COEF_W'(128);
    return set;
  endfunction

  function automatic tx_ffe_set_t random_set(input int kind);
    tx_ffe_set_t set;
    int          ends[3];
    ends = '{-256, 255, -255};
    set = '0;
    set.cursor = TX_CURSOR_W'($urandom_range(0, TX_TAPS - 1));
    for (int k = 0; k < TX_TAPS; k++) begin
      case (kind)
        0: set.coef[k] = TX_COEF_W'(pick(-256, 255));
        1: set.coef[k] = TX_COEF_W'(pick(-40, 40));
        2: set.coef[k] = TX_COEF_W'(ends[pick(0, 2)]);
        default: set.coef[k] = '0;
      endcase
    end
    if (kind == 3) set.coef[set.cursor] = TX_COEF_W'(pick(-256, 255));
    return set;
  endfunction

  function automatic logic [TX_Y_W-1:0] random_y();
    int choice;
    int segment;
    choice  = pick(0, 99);
    segment = pick(0, PD_SEGMENTS - 1);
    if (choice < 40) return TX_Y_W'(pick(Y_MIN, Y_MAX));
    if (choice < 55) return TX_Y_W'(Y_MIN + 64 * segment);
    if (choice < 70) return TX_Y_W'(Y_MIN + 64 * segment + 63);
    if (choice < 75) return TX_Y_W'(pick(Y_MIN, Y_MIN + 2));
    if (choice < 80) return TX_Y_W'(pick(Y_MAX - 2, Y_MAX));
    return TX_Y_W'(clip(Y_MIN + 64 * segment + pick(-1, 1), Y_MIN, Y_MAX));
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  // y = sat10((sum + 1) >> 1) over the 8 taps around symbol n + cursor
  function automatic int ffe_model(input int slot, input int position, output bit clipped,
                                   output bit absent);
    tx_ffe_set_t set;
    int          sum;
    int          index;
    int          source;
    int          level;
    int          y;
    set    = set_hist[slot+SET_LAG];
    sum    = 0;
    absent = 1'b0;
    for (int k = 0; k < TX_TAPS; k++) begin
      index  = position + int'(set.cursor) - k;
      source = slot;
      if (index < 0) begin
        source = slot - 1;
        index += LANES;
      end else if (index >= LANES) begin
        source = slot + 1;
        index -= LANES;
      end
      if (source >= 0 && sym_valid_hist[source]) begin
        level = LEVEL[sym_hist[source][index]];
      end else begin
        level  = 0;
        absent = 1'b1;
      end
      sum += tap(set, k) * level;
    end
    y       = (sum + 1) >>> 1;
    clipped = y > Y_MAX || y < Y_MIN;
    return clip(y, Y_MIN, Y_MAX);
  endfunction

  // code = sat8(B[i] + (((B[i+1] - B[i]) * f + 32) >> 6)) over 16 segments
  function automatic int predist_model(input pd_table_t table_in, input int y, output int segment,
                                       output int fraction, output int unclipped);
    int low;
    int high;
    segment   = (y + 512) >>> 6;
    fraction  = y + 512 - 64 * segment;
    low       = point(table_in, segment);
    high      = point(table_in, segment + 1);
    unclipped = low + (((high - low) * fraction + 32) >>> 6);
    return clip(unclipped, CODE_MIN, CODE_MAX);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus of one cycle
  // ---------------------------------------------------------------------------
  task automatic drive(input int at);
    bit                              reset;
    bit                              run;
    int                              change_percent;
    logic [LANES-1:0][ SYM_W-1:0]    symbols;
    logic [LANES-1:0][TX_Y_W-1:0]    y;

    reset = reset_low(at);
    run   = !reset && !stopped(at);
    if (at >= DROP_START && at < DROP_STOP && pick(0, 99) < DROP_PERCENT) run = 1'b0;

    // banks
    if (at < PLAIN_UNTIL) change_percent = 0;
    else if (at >= EVERY_START && at < EVERY_STOP) change_percent = 100;
    else change_percent = CHANGE_PERCENT;
    if (at == PLAIN_UNTIL || pick(0, 99) < change_percent) begin
      if (pick(0, 4) == 0) begin
        table_now    = identity_table();
        identity_now = 1'b1;
      end else begin
        table_now    = random_table(pick(0, 3));
        identity_now = 1'b0;
      end
    end
    if (at == PLAIN_UNTIL || pick(0, 99) < change_percent) begin
      set_now = pick(0, 5) == 0 ? reset_set() : random_set(pick(0, 3));
    end

    // slots
    for (int p = 0; p < LANES; p++) begin
      symbols[p] = SYM_W'($urandom);
      y[p]       = random_y();
    end

    // No symbols are presented while rst_n is low. In the lane their levels
    // would only reach slots that are discarded.
    run_hist[at]       = run;
    sym_valid_hist[at] = !reset && pick(0, 99) < 92;
    sym_hist[at]       = symbols;
    set_hist[at]       = set_now;
    y_valid_hist[at]   = pick(0, 99) < 92;
    y_hist[at]         = y;
    table_hist[at]     = table_now;
    identity_hist[at]  = identity_now;

    rst_n        = !reset;
    csr.run      = run;
    csr.ffe_set  = set_now;
    csr.pd_table = table_now;
    sym.valid    = sym_valid_hist[at];
    sym.sym      = symbols;
    pd_y.valid   = y_valid_hist[at];
    pd_y.y       = y;
  endtask

  // ---------------------------------------------------------------------------
  // Checks of one cycle
  // ---------------------------------------------------------------------------
  task automatic check_ffe(input int at);
    int   slot;
    logic want_valid;
    int   want;
    bit   clipped;
    bit   absent;
    bit   any_absent;
    slot = at - FFE_LAG;
    if (slot < 1) return;
    want_valid = sym_valid_hist[slot] && run_span(slot, at - 1);
    if (ffe_y.valid !== want_valid) begin
      $fatal(1, "ffe cycle %0d: valid expected %0b seen %0b (slot of cycle %0d)", at, want_valid,
             ffe_y.valid, slot);
    end
    if (!want_valid) return;
    y_slots++;
    any_absent = 1'b0;
    cursor_hits[set_hist[slot+SET_LAG].cursor]++;
    if (set_hist[slot+SET_LAG] != set_hist[slot+SET_LAG-1]) set_changes++;
    for (int p = 0; p < LANES; p++) begin
      want = ffe_model(slot, p, clipped, absent);
      any_absent |= absent;
      if (int'(signed'(ffe_y.y[p])) !== want || $isunknown(ffe_y.y[p])) begin
        $fatal(1, "ffe cycle %0d pos %0d cursor %0d: y expected %0d seen %0d", at, p,
               set_hist[slot+SET_LAG].cursor, want, int'(signed'(ffe_y.y[p])));
      end
      if (!clipped) y_exact++;
      else if (want == Y_MAX) y_clip_high++;
      else y_clip_low++;
    end
    if (any_absent) absent_neighbours++;
  endtask

  task automatic check_predist(input int at);
    int   slot;
    logic want_valid;
    int   want;
    int   segment;
    int   fraction;
    int   unclipped;
    int   y;
    slot = at - PD_LAG;
    if (slot < 1) return;
    want_valid = y_valid_hist[slot] && run_span(slot, at - 1);
    if (code.valid !== want_valid) begin
      $fatal(1, "predist cycle %0d: valid expected %0b seen %0b (y of cycle %0d)", at, want_valid,
             code.valid, slot);
    end
    if (!want_valid) return;
    code_slots++;
    if (table_hist[slot] != table_hist[slot-1]) table_changes++;
    for (int p = 0; p < LANES; p++) begin
      y    = int'(signed'(y_hist[slot][p]));
      want = predist_model(table_hist[slot], y, segment, fraction, unclipped);
      if (int'(signed'(code.code[p])) !== want || $isunknown(code.code[p])) begin
        $fatal(1, "predist cycle %0d pos %0d y %0d segment %0d f %0d: code expected %0d seen %0d",
               at, p, y, segment, fraction, want, int'(signed'(code.code[p])));
      end

      // The identity table must give y in DAC codes, rounded
      if (identity_hist[slot]) begin
        if (want != clip((y + 2) >>> 2, CODE_MIN, CODE_MAX)) begin
          $fatal(1, "model: identity table gives %0d for y %0d", want, y);
        end
        identity_checks++;
      end
      segment_hits[segment]++;
      if (fraction == 0) fraction_low++;
      if (fraction == 63) fraction_high++;
      if (unclipped > CODE_MAX) code_clip_high++;
      if (unclipped < CODE_MIN) code_clip_low++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  // Inputs change and outputs are read at the falling edge, so both belong to
  // the cycle that ends at the next rising edge.
  initial begin
    bit floors_met;
    cycle             = 0;
    fraction_low      = 0;
    fraction_high     = 0;
    code_clip_high    = 0;
    code_clip_low     = 0;
    identity_checks   = 0;
    table_changes     = 0;
    y_exact           = 0;
    y_clip_high       = 0;
    y_clip_low        = 0;
    absent_neighbours = 0;
    set_changes       = 0;
    code_slots        = 0;
    y_slots           = 0;
    foreach (segment_hits[i]) segment_hits[i] = 0;
    foreach (cursor_hits[i]) cursor_hits[i] = 0;
    table_now    = identity_table();
    identity_now = 1'b1;
    set_now      = reset_set();

    while (cycle < CYCLES) begin
      @(negedge clk);
      check_ffe(cycle);
      check_predist(cycle);
      drive(cycle);
      cycle++;
    end

    // coverage floors
    $display("tb_tx_predist: %0d code slots, %0d table changes, %0d identity positions",
             code_slots, table_changes, identity_checks);
    $display("tb_tx_predist: f = 0 %0d, f = 63 %0d, clipped high %0d low %0d", fraction_low,
             fraction_high, code_clip_high, code_clip_low);
    $display("tb_tx_predist: %0d y slots, %0d set changes, %0d slots next to an absent slot",
             y_slots, set_changes, absent_neighbours);
    $display("tb_tx_predist: y exact %0d, clipped high %0d low %0d", y_exact, y_clip_high,
             y_clip_low);
    floors_met = fraction_low >= MIN_EDGE_FRACTION && fraction_high >= MIN_EDGE_FRACTION &&
        code_clip_high >= MIN_CLIPPED && code_clip_low >= MIN_CLIPPED &&
        identity_checks >= MIN_IDENTITY && table_changes >= MIN_CHANGES &&
        set_changes >= MIN_CHANGES && y_exact >= MIN_EXACT_Y && y_clip_high >= MIN_CLIPPED &&
        y_clip_low >= MIN_CLIPPED && absent_neighbours >= MIN_ABSENT;
    for (int i = 0; i < PD_SEGMENTS; i++) begin
      if (segment_hits[i] < MIN_SEGMENT) begin
        $display("tb_tx_predist: segment %0d hit %0d times", i, segment_hits[i]);
        floors_met = 1'b0;
      end
    end
    for (int c = 0; c < TX_TAPS; c++) begin
      if (cursor_hits[c] < MIN_CURSOR) begin
        $display("tb_tx_predist: cursor %0d used by %0d slots", c, cursor_hits[c]);
        floors_met = 1'b0;
      end
    end
    if (!floors_met) $fatal(1, "coverage below its floor");
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $fatal(1, "watchdog: run did not finish in %0d cycles", WATCHDOG);
  end

endmodule
