// =============================================================================
// tb_ingress.sv : ingress correction, timing and LOS against a model
// =============================================================================

module tb_ingress;

  import dm_pkg::*;

  localparam int LANES = 64;
  localparam int CYCLES = 40_000;
  localparam int HISTORY = CYCLES + 16;
  localparam int SAMPLE_MAX = (1 << (SAMPLE_W - 1)) - 1;
  localparam int SAMPLE_MIN = -(1 << (SAMPLE_W - 1));

  // First LOS window after a reset with its measure exactly on LOS_HIGH
  localparam int THRESHOLD_RUNS = 2;
  localparam int THRESHOLD_AT[THRESHOLD_RUNS] = '{20_000, 30_000};
  localparam int THRESHOLD_WIN_LOG2 = 4;
  localparam int THRESHOLD_LENGTH = 120;
  localparam int LOS_LAG = 9;
  localparam int LOS_AT = 6;
  localparam int LINE = 16;

  // Directed LOS cases: one setting changes in a chosen cycle around the
  // start or the end of the third window after a reset
  localparam int DIRECTED_AT = 35_000;
  localparam int DIRECTED_LENGTH = 64;
  localparam int DIRECTED_FIELDS = 3;
  localparam int DIRECTED_OFFSETS = 9;
  localparam int DIRECTED_CASES = DIRECTED_FIELDS * DIRECTED_OFFSETS;
  localparam int DIRECTED_AMPLITUDE = 10;
  localparam int DIRECTED_FIRST = 3;
  localparam int DIRECTED_START = DIRECTED_FIRST + 8;
  localparam int DIRECTED_END = DIRECTED_START + 3;

  typedef logic [LANES-1:0][SAMPLE_W-1:0] vector_t;

  typedef struct {
    logic [SLICES-1:0] align;
    int                offset[SLICES];
    int                gain[SLICES];
  } setting_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  dm_sample_if #(.LANES(LANES)) raw ();
  dm_sample_if #(.LANES(LANES)) out ();
  dm_csr_if csr ();
  dm_cal_if cal ();

  dm_ingress #(
      .LANES(LANES)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .raw  (raw),
      .out  (out),
      .csr  (csr),
      .cal  (cal)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Behavioural correction
  // ---------------------------------------------------------------------------
  function automatic int correct(input int x, input int offset, input int gain);
    longint scaled;
    longint value;
    scaled = longint'(2 * x + offset) * longint'(gain) + 64'sd512;
    // Floor division by 1024 for either sign
    value  = scaled >= 0 ? scaled / 1024 : -((-scaled + 1023) / 1024);
    if (value > longint'(SAMPLE_MAX)) value = longint'(SAMPLE_MAX);
    if (value < longint'(SAMPLE_MIN)) value = longint'(SAMPLE_MIN);
    return int'(value);
  endfunction

  function automatic int signed_sample(input logic [SAMPLE_W-1:0] code);
    return code[SAMPLE_W-1] ? int'(code) - (1 << SAMPLE_W) : int'(code);
  endfunction

  // ---------------------------------------------------------------------------
  // History of every cycle
  // ---------------------------------------------------------------------------
  bit       reset_low  [HISTORY];
  bit       accepted   [HISTORY];
  vector_t  presented  [HISTORY];
  setting_t active     [HISTORY];
  los_cfg_t los_setting[HISTORY];
  bit       counted    [HISTORY];
  int       magnitude  [HISTORY];

  function automatic vector_t effective(input int cycle);
    if (cycle < 0 || !accepted[cycle]) return '0;
    return presented[cycle];
  endfunction

  // ---------------------------------------------------------------------------
  // LOS model over the expected output vectors
  // ---------------------------------------------------------------------------
  bit       los_state;
  int       window_position;
  los_cfg_t window_setting;
  longint   window_sum;
  int       low_run;
  int       high_run;
  int       los_changes;
  bit       los_line        [LINE];

  function automatic void los_reset();
    los_state       = 1'b1;
    window_position = 0;
    window_sum      = 0;
    low_run         = 0;
    high_run        = 0;
    for (int i = 0; i < LINE; i++) los_line[i] = 1'b1;
  endfunction

  function automatic void los_vector(input int vector);
    longint measure;
    int     assert_count;
    int     release_count;
    if (window_position == 0) window_setting = los_setting[vector+LOS_AT];
    window_sum += longint'(magnitude[vector]);
    window_position++;
    if (window_position < (1 << window_setting.win_log2)) return;

    measure = window_sum / (longint'(32) << window_setting.win_log2);
    assert_count = window_setting.assert_count == 0 ? 1 : int'(window_setting.assert_count);
    release_count = window_setting.release_count == 0 ? 1 : int'(window_setting.release_count);
    low_run = measure < longint'(window_setting.low) ? (low_run < 255 ? low_run + 1 : 255) : 0;
    high_run = measure >= longint'(window_setting.high) ? (high_run < 255 ? high_run + 1 : 255) : 0;
    if (!los_state && low_run >= assert_count) begin
      los_state = 1'b1;
      los_changes++;
    end else if (los_state && high_run >= release_count) begin
      los_state = 1'b0;
      los_changes++;
    end
    window_position = 0;
    window_sum      = 0;
  endfunction

  // The steps of the cycle before are complete, so the vector that reached
  // the accumulator then is judged now and shows LOS_LAG - LOS_AT later.
  function automatic bit los_expected(input int cycle);
    int last;
    int vector;
    last   = cycle - 1;
    vector = last - LOS_AT;
    if (last < 0) return 1'b1;
    if (reset_low[last]) begin
      los_reset();
    end else if (vector >= 0 && counted[vector] && !reset_low[vector+4] && !reset_low[vector+5]) begin
      los_vector(vector);
    end
    los_line[(last+LOS_LAG-LOS_AT)%LINE] = los_state;
    return los_line[cycle%LINE];
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  int amplitude;
  bit level_phase;

  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int random_offset();
    case ($urandom_range(
        3
    ))
      0:       return $urandom_range(1) == 1 ? 127 : -128;
      1:       return 0;
      default: return pick(-128, 127);
    endcase
  endfunction

  function automatic int random_gain();
    case ($urandom_range(
        4
    ))
      0:       return $urandom_range(1) == 1 ? 1023 : 0;
      1:       return GAIN_UNITY;
      default: return pick(0, 1023);
    endcase
  endfunction

  function automatic vector_t random_vector();
    vector_t vector;
    for (int p = 0; p < LANES; p++) begin
      int value;
      if (level_phase) begin
        value = $urandom_range(1) == 1 ? amplitude : -amplitude;
      end else begin
        case ($urandom_range(
            9
        ))
          0:       value = $urandom_range(1) == 1 ? SAMPLE_MAX : SAMPLE_MIN;
          default: value = pick(-amplitude, amplitude);
        endcase
      end
      if (value < SAMPLE_MIN) value = SAMPLE_MIN;
      if (value > SAMPLE_MAX) value = SAMPLE_MAX;
      vector[p] = SAMPLE_W'(value);
    end
    return vector;
  endfunction

  task automatic randomize_settings();
    logic [SLICES-1:0][OFFSET_W-1:0] offset;
    logic [SLICES-1:0][  GAIN_W-1:0] gain;
    for (int s = 0; s < SLICES; s++) begin
      offset[s] = OFFSET_W'(random_offset());
      gain[s]   = GAIN_W'(random_gain());
    end
    csr.ingress_cfg.align  <= {$urandom, $urandom} > 64'h8000_0000_0000_0000 ? '0 : $urandom;
    csr.ingress_cfg.offset <= offset;
    csr.ingress_cfg.gain   <= gain;
  endtask

  task automatic randomize_calibration();
    logic [SLICES-1:0][OFFSET_W-1:0] offset;
    logic [SLICES-1:0][  GAIN_W-1:0] gain;
    for (int s = 0; s < SLICES; s++) begin
      offset[s] = OFFSET_W'(random_offset());
      gain[s]   = GAIN_W'(random_gain());
    end
    cal.offset <= offset;
    cal.gain   <= gain;
    cal.enable <= $urandom_range(2) == 0;
  endtask

  task automatic set_unity();
    for (int s = 0; s < SLICES; s++) begin
      csr.ingress_cfg.offset[s] <= '0;
      csr.ingress_cfg.gain[s]   <= GAIN_W'(GAIN_UNITY);
    end
    csr.ingress_cfg.align <= '0;
    cal.enable            <= 1'b0;
  endtask

  task automatic randomize_los();
    case ($urandom_range(
        4
    ))
      0:       csr.los_cfg.low <= LOS_LEVEL_W'(pick(2, 10));
      1:       csr.los_cfg.high <= LOS_LEVEL_W'(pick(4, 16));
      2:       csr.los_cfg.win_log2 <= LOS_WIN_W'(pick(0, 3));
      3:       csr.los_cfg.assert_count <= LOS_COUNT_W'(pick(0, 3));
      default: csr.los_cfg.release_count <= LOS_COUNT_W'(pick(0, 3));
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Directed LOS cases
  // ---------------------------------------------------------------------------
  // Three high windows of four vectors release LOS. The case changes the
  // length, the high level or the release count of the third window, which
  // starts with vector DIRECTED_START after the case begins.
  int directed_case;
  int directed_release;
  int directed_checks;

  function automatic int directed_change(input int index);
    int offset;
    offset = index % DIRECTED_OFFSETS;
    if (offset < 3) return DIRECTED_START + 5 + offset;
    return DIRECTED_END + 4 + offset - 3;
  endfunction

  // First vector of the releasing window, -1 for none
  function automatic int directed_expected(input int index);
    if (directed_change(index) > DIRECTED_START + 6) return DIRECTED_END;
    case (index / DIRECTED_OFFSETS)
      0:       return DIRECTED_START + 1;
      1:       return -1;
      default: return DIRECTED_END + 4;
    endcase
  endfunction

  task automatic directed_step(input int cycle);
    int begin_at;
    int step;
    begin_at = DIRECTED_AT + directed_case * DIRECTED_LENGTH;
    step = cycle - begin_at;

    if (step == 0) begin
      directed_release = -1;
      csr.los_cfg.low           <= 8'd4;
      csr.los_cfg.high          <= 8'd8;
      csr.los_cfg.win_log2      <= 4'd2;
      csr.los_cfg.assert_count  <= 8'd1;
      csr.los_cfg.release_count <= 8'd3;
      set_unity();
    end
    if (step == directed_change(directed_case)) begin
      case (directed_case / DIRECTED_OFFSETS)
        0:       csr.los_cfg.win_log2 <= 4'd1;
        1:       csr.los_cfg.high <= 8'd12;
        default: csr.los_cfg.release_count <= 8'd4;
      endcase
    end
    rst_n     <= step >= DIRECTED_FIRST;
    raw.valid <= step >= DIRECTED_FIRST;
    for (int p = 0; p < LANES; p++) begin
      raw.sample[p] <= SAMPLE_W'($urandom_range(1) == 1 ? DIRECTED_AMPLITUDE : -DIRECTED_AMPLITUDE);
    end

    // LOS of this cycle, already checked against the model
    if (step > DIRECTED_FIRST && directed_release < 0 && csr.los === 1'b0) begin
      directed_release = step - LOS_LAG;
    end
    if (step == DIRECTED_LENGTH - 1) begin
      if (directed_release != directed_expected(directed_case)) begin
        $fatal(1, "LOS case %0d: release after vector %0d, expected %0d", directed_case,
               directed_release, directed_expected(directed_case));
      end
      directed_checks++;
      directed_case++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Check of one cycle
  // ---------------------------------------------------------------------------
  int checked;
  int saturated;
  int aligned_checked;
  int reset_cycles;
  int threshold_first;
  int threshold_end;
  int threshold_checks;

  task automatic check_cycle(input int cycle);
    int      vector;
    bit      expect_valid;
    vector_t expected;
    bit      los_model;

    vector       = cycle - INGRESS_LATENCY;
    expect_valid = vector - APPLY_DELAY + 1 >= 0 && accepted[vector];
    for (int i = 1; i < INGRESS_LATENCY; i++) begin
      if (vector + i >= 0 && reset_low[vector+i]) expect_valid = 1'b0;
    end

    expected = '0;
    if (expect_valid) begin
      setting_t setting;
      vector_t  current;
      vector_t  previous;
      int       magnitude_sum;
      setting = active[vector-APPLY_DELAY+1];
      current = effective(vector);
      previous = effective(vector - 1);
      magnitude_sum = 0;
      for (int p = 0; p < LANES; p++) begin
        int slice;
        int x;
        int value;
        slice = p % SLICES;
        x     = signed_sample(setting.align[slice] ? previous[p] : current[p]);
        value = correct(x, setting.offset[slice], setting.gain[slice]);
        if (value == SAMPLE_MAX || value == SAMPLE_MIN) saturated++;
        if (setting.align[slice]) aligned_checked++;
        expected[p] = SAMPLE_W'(value);
        if (p < SLICES) magnitude_sum += value < 0 ? -value : value;
      end
      magnitude[vector] = magnitude_sum;
    end
    if (vector >= 0) counted[vector] = expect_valid;

    if (out.valid !== expect_valid || out.sample !== expected) begin
      for (int p = 0; p < LANES; p++) begin
        if (out.sample[p] !== expected[p]) begin
          $display("cycle %0d vector %0d position %0d: expected %0d seen %0d", cycle, vector, p,
                   signed_sample(expected[p]), signed_sample(out.sample[p]));
        end
      end
      $display("cycle %0d: valid expected %0d seen %0d", cycle, expect_valid, out.valid);
      $fatal(1, "ingress output mismatch");
    end
    if (expect_valid) checked++;

    // Exact LOS release at the end of the first window after the reset
    if (threshold_first >= 0) begin
      int decided;
      decided = threshold_first + (1 << THRESHOLD_WIN_LOG2) - 1 + LOS_LAG;
      if (cycle == decided - 1 && csr.los !== 1'b1) begin
        $fatal(1, "cycle %0d: LOS released before the first window ended", cycle);
      end
      if (cycle == decided) begin
        if (csr.los !== 1'b0) begin
          $fatal(1, "cycle %0d: LOS not released by a first window exactly at LOS_HIGH", cycle);
        end
        threshold_checks++;
        threshold_first = -1;
      end
    end

    los_model = los_expected(cycle);
    if (csr.los !== los_model) begin
      $display("cycle %0d: LOS seen %0d, model %0d", cycle, csr.los, los_model);
      $fatal(1, "LOS mismatch");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int reset_left;
    int phase_left;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n                     = 1'b0;
    raw.valid                 = 1'b0;
    raw.sample                = '0;
    cal.enable                = 1'b0;
    cal.offset                = '0;
    cal.gain                  = '0;
    cal.trim                  = '0;
    csr.los_cfg.low           = 8'd4;
    csr.los_cfg.high          = 8'd8;
    level_phase               = 1'b0;
    csr.los_cfg.win_log2      = 4'd2;
    csr.los_cfg.assert_count  = 8'd2;
    csr.los_cfg.release_count = 8'd3;
    set_unity();
    amplitude = 60;
    reset_left = 4;
    phase_left = 0;
    threshold_first = -1;
    threshold_end = 0;
    threshold_checks = 0;
    los_reset();

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Output of this cycle, then the inputs
      check_cycle(cycle);

      if (cycle >= DIRECTED_AT && directed_case < DIRECTED_CASES) begin
        directed_step(cycle);
      end else begin
        for (int i = 0; i < THRESHOLD_RUNS; i++) begin
          if (cycle == THRESHOLD_AT[i]) begin
            reset_left    = 3;
            threshold_end = cycle + THRESHOLD_LENGTH;
            csr.los_cfg.win_log2      <= LOS_WIN_W'(THRESHOLD_WIN_LOG2);
            csr.los_cfg.assert_count  <= LOS_COUNT_W'(2);
            csr.los_cfg.release_count <= LOS_COUNT_W'(i);
            level_phase = 1'b1;
            amplitude   = int'(csr.los_cfg.high);
            phase_left  = THRESHOLD_LENGTH;
            set_unity();
          end
        end

        if (reset_left > 0) begin
          reset_left--;
        end else if (cycle >= threshold_end && $urandom_range(2999) == 0) begin
          reset_left = pick(1, 3);
          csr.los_cfg.win_log2      <= LOS_WIN_W'(pick(0, 3));
          csr.los_cfg.assert_count  <= LOS_COUNT_W'(pick(0, 3));
          csr.los_cfg.release_count <= LOS_COUNT_W'(pick(0, 3));
        end
        rst_n     <= reset_left == 0;
        raw.valid <= reset_left == 0;

        if (phase_left == 0) begin
          phase_left  = pick(50, 400);
          level_phase = 1'b0;
          case ($urandom_range(
              4
          ))
            0:       amplitude = pick(0, 3);
            1:       amplitude = pick(4, 20);
            2: begin
              // Every sample on one level, so window measures land on the thresholds
              level_phase = 1'b1;
              amplitude   = int'(csr.los_cfg.low) + pick(-1, 0);
              if ($urandom_range(1) == 1) amplitude = int'(csr.los_cfg.high) + pick(-1, 0);
            end
            default: amplitude = pick(20, 200);
          endcase
          if (level_phase || $urandom_range(3) == 0) set_unity();
        end
        phase_left--;

        if (!level_phase && $urandom_range(19) == 0) randomize_settings();
        if (!level_phase && $urandom_range(29) == 0) randomize_calibration();
        if (cycle >= threshold_end && $urandom_range(199) == 0) randomize_los();

        raw.sample <= random_vector();
      end

      // Record what the design sees in this cycle once the drives settle
      @(posedge clk);
      reset_low[cycle] = !rst_n;
      accepted[cycle] = rst_n && raw.valid;
      presented[cycle] = raw.sample;
      los_setting[cycle] = csr.los_cfg;
      active[cycle].align = csr.ingress_cfg.align;
      for (int s = 0; s < SLICES; s++) begin
        active[cycle].offset[s] =
            signed_sample(cal.enable ? cal.offset[s] : csr.ingress_cfg.offset[s]);
        active[cycle].gain[s] = cal.enable ? int'(cal.gain[s]) : int'(csr.ingress_cfg.gain[s]);
      end
      if (!rst_n) reset_cycles++;
      if (cycle < threshold_end && cycle > 0 && accepted[cycle] && reset_low[cycle-1]) begin
        threshold_first = cycle;
      end
    end

    $display(
        "checked %0d vectors (%0d saturated samples, %0d aligned samples, %0d reset cycles, %0d LOS changes, %0d threshold releases, %0d LOS setting cases)",
        checked, saturated, aligned_checked, reset_cycles, los_changes, threshold_checks,
        directed_checks);
    if (saturated == 0 || aligned_checked == 0 || reset_cycles == 0 || los_changes < 2 ||
        threshold_checks != THRESHOLD_RUNS || directed_checks != DIRECTED_CASES) begin
      $fatal(1, "stimulus missed a corner case");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
