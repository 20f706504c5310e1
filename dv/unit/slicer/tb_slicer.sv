// =============================================================================
// tb_slicer.sv : slicer, delay line and path select against a model
// =============================================================================

module tb_slicer #(
    parameter int LANES = 32
);

  import dm_pkg::*;

  // ---------------------------------------------------------------------------
  // Timing and limits
  // ---------------------------------------------------------------------------
  localparam int CYCLES = 8000;
  localparam int WATCHDOG = CYCLES + 500;
  localparam int HIST = CYCLES + 128;
  localparam int FFE_AT = 9;
  localparam int EARLY_AT = 10;
  localparam int MLSE_AT = 59;
  localparam int LATE_AT = 60;
  localparam int SLICE_LAG = EARLY_AT - FFE_AT;
  localparam int DELAY_LAG = MLSE_AT - FFE_AT;
  localparam int SELECT_LAG = LATE_AT - MLSE_AT;
  localparam int LATE_LAG = LATE_AT - FFE_AT;
  localparam int CFG_LAG = FFE_AT + 1;
  localparam int Y_MAX = 2 ** (Y_W - 1) - 1;
  localparam int Y_MIN = -(2 ** (Y_W - 1));
  localparam int SCALE_MAX = 2 ** SCALE_W - 1;
  localparam int MARGIN_MAX = 2 ** MARGIN_W - 1;
  localparam int PATH_START = 1500;
  localparam int PATH_STOP = 6500;

  // Reset windows, first cycle and length
  localparam int RESET_COUNT = 5;
  localparam int RESET_START[RESET_COUNT] = '{0, 2200, 3700, 5000, 7100};
  localparam int RESET_LEN[RESET_COUNT] = '{4, 12, 1, 80, 30};

  // Coverage floors
  localparam int MIN_TIES = 500;
  localparam int MIN_EDGES = 500;
  localparam int MIN_SAT = 100;
  localparam int MIN_FULL = 200;
  localparam int MIN_MLSE = 1000;
  localparam int MIN_SWITCH = 100;
  localparam int MIN_CHANGES = 200;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  dm_ffe_if #(.LANES(LANES)) ffe_in ();
  dm_csr_if csr ();
  dm_target_if target ();
  dm_decision_if #(.LANES(LANES)) mlse_in ();
  dm_decision_if #(.LANES(LANES)) early_tap ();
  dm_decision_if #(.LANES(LANES)) late_tap ();

  dm_slicer #(
      .LANES(LANES)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ffe_in   (ffe_in),
      .csr      (csr),
      .target   (target),
      .mlse_in  (mlse_in),
      .early_tap(early_tap),
      .late_tap (late_tap)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus history by cycle
  // ---------------------------------------------------------------------------
  logic        [LANES-1:0][Y_W-1:0]   y_hist     [HIST];
  logic                               valid_hist [HIST];
  slicer_cfg_t                        cfg_hist   [HIST];
  logic                               path_hist  [HIST];
  logic        [LANES-1:0][SYM_W-1:0] msym_hist  [HIST];
  logic        [LANES-1:0]            mrel_hist  [HIST];

  int cycle;
  int ties;
  int edges;
  int saturated;
  int full_scale;
  int mlse_checks;
  int slicer_checks;
  int switches;
  int changes;

  // ---------------------------------------------------------------------------
  // Reference model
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

  function automatic int clip(input int value, input int low, input int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic void thresholds(input slicer_cfg_t cfg, output int lo, output int mid,
                                     output int hi);
    if (cfg.derived) begin
      lo  = clip(-2 * int'(cfg.scale), Y_MIN, Y_MAX);
      mid = 0;
      hi  = clip(2 * int'(cfg.scale), Y_MIN, Y_MAX);
    end else begin
      lo  = int'($signed(cfg.thr_lo));
      mid = int'($signed(cfg.thr_mid));
      hi  = int'($signed(cfg.thr_hi));
    end
  endfunction

  function automatic int y_value(input logic [Y_W-1:0] code);
    return int'($signed(code));
  endfunction

  function automatic int distance(input int a, input int b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic void decide(input slicer_cfg_t cfg, input logic [Y_W-1:0] y_code,
                                 output logic [SYM_W-1:0] sym, output logic rel);
    int y;
    int lo;
    int mid;
    int hi;
    int nearest;
    y = y_value(y_code);
    thresholds(cfg, lo, mid, hi);

    // symbol, ties go up
    if (y >= hi) sym = SYM_P3;
    else if (y >= mid) sym = SYM_P1;
    else if (y >= lo) sym = SYM_M1;
    else sym = SYM_M3;

    // margin to the nearest threshold
    nearest = distance(y, lo);
    if (distance(y, mid) < nearest) nearest = distance(y, mid);
    if (distance(y, hi) < nearest) nearest = distance(y, hi);
    rel = (nearest >= int'(cfg.margin));

    // coverage
    if (nearest == 0) ties++;
    if (cfg.margin != 0 && (nearest == int'(cfg.margin) || nearest + 1 == int'(cfg.margin)))
      edges++;
    if (cfg.derived && cfg.scale > SCALE_W'(Y_MAX / 2) && (y == lo || y == hi)) saturated++;
    if (y == Y_MIN || y == Y_MAX) full_scale++;
  endfunction

  // ---------------------------------------------------------------------------
  // Random settings and samples
  // ---------------------------------------------------------------------------
  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic slicer_cfg_t random_cfg();
    slicer_cfg_t cfg;
    int lo;
    int mid;
    int hi;
    cfg.derived = 1'($urandom_range(0, 1));
    cfg.follow  = 1'($urandom_range(0, 1));

    // register thresholds, mostly ordered
    lo = pick(Y_MIN, 0);
    mid = pick(lo, clip(lo + 300, Y_MIN, Y_MAX));
    hi = pick(mid, Y_MAX);
    if ($urandom_range(0, 7) == 0) begin
      lo  = pick(Y_MIN, Y_MAX);
      mid = pick(Y_MIN, Y_MAX);
      hi  = pick(Y_MIN, Y_MAX);
    end
    if ($urandom_range(0, 9) == 0) begin
      lo  = Y_MIN;
      mid = 0;
      hi  = Y_MAX;
    end
    cfg.thr_lo  = Y_W'(lo);
    cfg.thr_mid = Y_W'(mid);
    cfg.thr_hi  = Y_W'(hi);

    // scale, with saturating values
    case ($urandom_range(
        0, 4
    ))
      0: cfg.scale = SCALE_W'(pick(0, 8));
      1: cfg.scale = SCALE_W'(pick(Y_MAX / 2 - 2, SCALE_MAX));
      2: cfg.scale = SCALE_W'(SCALE_MAX);
      default: cfg.scale = SCALE_W'(pick(0, SCALE_MAX));
    endcase

    // margin, zero and large included
    case ($urandom_range(
        0, 5
    ))
      0: cfg.margin = '0;
      1: cfg.margin = MARGIN_W'(pick(200, MARGIN_MAX));
      2: cfg.margin = MARGIN_W'(MARGIN_MAX);
      default: cfg.margin = MARGIN_W'(pick(1, 64));
    endcase
    return cfg;
  endfunction

  function automatic logic [Y_W-1:0] random_y(input slicer_cfg_t cfg);
    int lo;
    int mid;
    int hi;
    int target;
    thresholds(cfg, lo, mid, hi);
    case ($urandom_range(
        0, 2
    ))
      0: target = lo;
      1: target = mid;
      default: target = hi;
    endcase
    case ($urandom_range(
        0, 9
    ))
      0, 1: target = target + pick(-1, 1);
      2, 3:
      target = target + (($urandom_range(0, 1) != 0) ? 1 : -1) * (int'(cfg.margin) + pick(-1, 0));
      4: target = ($urandom_range(0, 1) != 0) ? Y_MIN : Y_MAX;
      default: target = pick(Y_MIN, Y_MAX);
    endcase
    return Y_W'(clip(target, Y_MIN, Y_MAX));
  endfunction

  // ---------------------------------------------------------------------------
  // Drive the inputs of one cycle
  // ---------------------------------------------------------------------------
  slicer_cfg_t              cfg_now;
  logic        [SCALE_W-1:0] scale_now;
  logic                      path_now;

  task automatic drive(input int at);
    logic                               in_valid;
    logic        [LANES-1:0][  Y_W-1:0] y;
    logic        [LANES-1:0][SYM_W-1:0] msym;
    logic        [LANES-1:0]            mrel;
    int                                 source;
    slicer_cfg_t                        cfg_use;

    // settings in mid-traffic
    if ($urandom_range(0, 15) == 0) begin
      cfg_now = random_cfg();
      changes++;
    end
    if (at >= PATH_START && at < PATH_STOP && $urandom_range(0, 5) == 0) begin
      path_now = !path_now;
      switches++;
    end
    if (at == PATH_STOP) path_now = 1'b0;

    // adapted L, moving by small steps with rare jumps
    case ($urandom_range(0, 15))
      0: scale_now = SCALE_W'(pick(0, SCALE_MAX));
      1, 2: scale_now = scale_now + 1'b1;
      3, 4: scale_now = scale_now - 1'b1;
      default: ;
    endcase

    // the model takes L in place of SCALE where the DUT does
    cfg_hist[at] = cfg_now;
    if (cfg_now.follow) cfg_hist[at].scale = scale_now;
    path_hist[at] = path_now;

    // FFE vector, valid once nine cycles run without reset
    in_valid = reset_free(at - FFE_AT, at - 1) && ($urandom_range(0, 49) != 0);
    cfg_use = (at >= CFG_LAG) ? cfg_hist[at-CFG_LAG] : cfg_now;
    for (int p = 0; p < LANES; p++) y[p] = random_y(cfg_use);
    valid_hist[at] = in_valid;
    y_hist[at]     = y;

    // MLSE vector, aligned with the delay line
    source         = at - DELAY_LAG;
    for (int p = 0; p < LANES; p++) begin
      msym[p] = SYM_W'($urandom);
      mrel[p] = 1'($urandom);
    end
    msym_hist[at] = msym;
    mrel_hist[at] = mrel;

    rst_n          <= !reset_low(at);
    csr.slicer_cfg <= cfg_now;
    target.scale   <= scale_now;
    target.alpha   <= '0;
    csr.path_mlse  <= path_now;
    ffe_in.valid   <= in_valid;
    ffe_in.y       <= y;
    mlse_in.mlse   <= 1'b1;
    mlse_in.sym    <= msym;
    mlse_in.rel    <= mrel;
    if (source >= 0) begin
      mlse_in.valid <= valid_hist[source] && reset_free(source, at - 1);
      mlse_in.y     <= y_hist[source];
    end else begin
      mlse_in.valid <= 1'b0;
      mlse_in.y     <= '0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks of one cycle
  // ---------------------------------------------------------------------------
  task automatic check_early(input int at);
    int                      source;
    logic                    want_valid;
    logic        [SYM_W-1:0] sym;
    logic                    rel;
    slicer_cfg_t             cfg;
    source = at - SLICE_LAG;
    if (source < CFG_LAG) return;
    want_valid = valid_hist[source] && !reset_low(source);
    if (early_tap.valid !== want_valid) begin
      $fatal(1, "early tap cycle %0d: valid expected %0b seen %0b", at, want_valid,
             early_tap.valid);
    end
    if (!want_valid) return;
    if (early_tap.mlse !== 1'b0) $fatal(1, "early tap cycle %0d: mlse bit set", at);
    cfg = cfg_hist[source-CFG_LAG];
    for (int p = 0; p < LANES; p++) begin
      decide(cfg, y_hist[source][p], sym, rel);
      if (early_tap.y[p] !== y_hist[source][p] || early_tap.sym[p] !== sym ||
          early_tap.rel[p] !== rel) begin
        $display("settings: derived %0b thr %0d/%0d/%0d scale %0d margin %0d", cfg.derived, y_value(
                 cfg.thr_lo), y_value(cfg.thr_mid), y_value(cfg.thr_hi), cfg.scale, cfg.margin);
        $fatal(
            1,
            "early tap cycle %0d pos %0d y %0d: expected sym %0d rel %0b, seen y %0d sym %0d rel %0b",
            at, p, y_value(y_hist[source][p]), sym, rel, y_value(early_tap.y[p]), early_tap.sym[p],
            early_tap.rel[p]);
      end
    end
  endtask

  task automatic check_late(input int at);
    int                      source;
    int                      mlse_at;
    logic                    want_valid;
    logic                    path;
    logic        [SYM_W-1:0] sym;
    logic                    rel;
    slicer_cfg_t             cfg;
    source = at - LATE_LAG;
    if (source < CFG_LAG) return;
    mlse_at    = at - SELECT_LAG;
    want_valid = valid_hist[source] && reset_free(source, at - 1);
    if (late_tap.valid !== want_valid) begin
      $fatal(1, "late tap cycle %0d: valid expected %0b seen %0b (vector from ffe cycle %0d)", at,
             want_valid, late_tap.valid, source);
    end
    if (!want_valid) return;
    path = path_hist[source-CFG_LAG];
    cfg  = cfg_hist[source-CFG_LAG];
    if (late_tap.mlse !== path) begin
      $fatal(1, "late tap cycle %0d: mlse bit expected %0b seen %0b", at, path, late_tap.mlse);
    end
    if (path) mlse_checks++;
    else slicer_checks++;
    for (int p = 0; p < LANES; p++) begin
      if (path) begin
        sym = msym_hist[mlse_at][p];
        rel = mrel_hist[mlse_at][p];
      end else begin
        decide(cfg, y_hist[source][p], sym, rel);
      end
      if (late_tap.y[p] !== y_hist[source][p] || late_tap.sym[p] !== sym ||
          late_tap.rel[p] !== rel) begin
        $fatal(
            1,
            "late tap cycle %0d pos %0d y %0d %s path: expected sym %0d rel %0b, seen y %0d sym %0d rel %0b",
            at, p, y_value(y_hist[source][p]), path ? "mlse" : "slicer", sym, rel, y_value(
            late_tap.y[p]), late_tap.sym[p], late_tap.rel[p]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  initial begin
    cycle         = 0;
    ties          = 0;
    edges         = 0;
    saturated     = 0;
    full_scale    = 0;
    mlse_checks   = 0;
    slicer_checks = 0;
    switches      = 0;
    changes       = 0;
    cfg_now       = random_cfg();
    scale_now     = SCALE_W'(64);
    path_now      = 1'b0;
    drive(0);
    while (cycle < CYCLES) begin
      @(posedge clk);
      check_early(cycle);
      check_late(cycle);
      cycle++;
      drive(cycle);
    end

    // coverage floors
    $display("tb_slicer: ties %0d, margin edges %0d, saturated thresholds %0d, full scale %0d",
             ties, edges, saturated, full_scale);
    $display("tb_slicer: late vectors %0d slicer, %0d mlse, %0d path switches, %0d changes",
             slicer_checks, mlse_checks, switches, changes);
    if (ties < MIN_TIES || edges < MIN_EDGES || saturated < MIN_SAT ||
        full_scale < MIN_FULL || mlse_checks < MIN_MLSE || switches < MIN_SWITCH ||
        changes < MIN_CHANGES) begin
      $fatal(1, "coverage below its floor");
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
