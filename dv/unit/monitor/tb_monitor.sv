// =============================================================================
// tb_monitor.sv : monitor unit against a cycle model
// =============================================================================

module tb_monitor #(
    parameter int LANES = 32
);

  import dm_pkg::*;
  import dm_monitor_pkg::*;

  // ---------------------------------------------------------------------------
  // Timing and limits
  // ---------------------------------------------------------------------------
  localparam int CYCLES = 60000;
  localparam int WATCHDOG = CYCLES + 500;
  localparam int PLAN = CYCLES + 64;
  localparam int RING = 64;
  localparam int TAP_DISTANCE = 50;
  localparam int VECTOR_LAG = 3;  // late tap of cycle c lands at the edge ending c + 3
  localparam int EVENT_LAG = 1;  // input event of cycle t lands at the edge ending t + 1
  localparam int SNR_LAG = 12;  // last sample of cycle c published at the edge ending c + 12
  localparam int SWEEP_CYCLES = HIST_WORDS;
  localparam int FLUSH_CYCLES = 4;
  localparam int MERGE_W = $clog2(LANES / MLSE_BLOCK + 1);
  localparam int MERGE_MAX = LANES / MLSE_BLOCK;
  localparam longint COUNT_MAX = (64'd1 << COUNT_W) - 1;
  localparam int DB_MAX = (1 << (SNR_DB_W - 1)) - 1;
  localparam int DB_MIN = -(1 << (SNR_DB_W - 1));
  localparam real DB_LIMIT = 0.01;
  localparam real TARGET_LIMIT = 0.1;
  localparam real TARGET_NOISE = 64.0;  // error power per sample for that comparison
  localparam int TARGET_SAMPLES = 256;

  // Reset windows, first cycle and length
  localparam int RESET_COUNT = 3;
  localparam int RESET_START[RESET_COUNT] = '{0, 21007, 40003};
  localparam int RESET_LEN[RESET_COUNT] = '{4, 7, 2};
  localparam int RESET_LEAD = 200;

  // Saturation window: counters loaded below their limit, driven across it,
  // held there and cleared
  localparam int PRELOAD_AT = 52000;
  localparam int SATURATE_END = PRELOAD_AT + 600;
  localparam int SATURATE_CLEAR_AT = PRELOAD_AT + 500;
  localparam longint PRELOAD_BELOW = 150;

  // Signal phases: noiseless, no signal, then noisy
  localparam int CLEAN_START = 3000;
  localparam int CLEAN_STOP = 5500;
  localparam int SILENT_START = 6000;
  localparam int SILENT_STOP = 8500;

  // Coverage floors
  localparam int MIN_RUNS = 8;
  localparam int MIN_RESTARTS = 2;
  localparam int MIN_BINS = 1500;
  localparam int MIN_DB_CHECKS = 20000;
  localparam int MIN_WINDOWS = 200;
  localparam int MIN_SNAPSHOTS = 800;
  localparam int MIN_CLEAR_HITS = 20;
  localparam int MIN_BOTH = 3;
  localparam int MIN_DISAGREE = 500;
  localparam int MIN_UNSEEN = 40;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                          clk;
  logic                          rst_n;
  logic [MERGE_W-1:0]            merges;
  logic                          relock;
  logic                          los_event;

  dm_decision_if #(.LANES(LANES)) early_tap ();
  dm_decision_if #(.LANES(LANES)) late_tap ();
  dm_target_if target ();
  dm_monitor_csr_if csr ();

  dm_monitor #(
      .LANES(LANES)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .early_tap  (early_tap),
      .late_tap   (late_tap),
      .target     (target),
      .merges     (merges),
      .relock     (relock),
      .los_event  (los_event),
      .csr        (csr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  typedef struct {
    logic                        valid;
    logic [LANES-1:0][Y_W-1:0]   y;
    logic [LANES-1:0][SYM_W-1:0] sym;
  } vector_t;

  typedef struct {
    longint signal;
    longint error;
    real    target_signal;
    real    target_error;
    int     samples;
    int     windows;
  } snr_result_t;

  vector_t     ring              [        RING];
  int          last_reset;
  longint      add_at            [        PLAN] [MON_COUNTERS];
  longint      live              [MON_COUNTERS];
  longint      snap              [MON_COUNTERS];

  // SNR
  int          snr_position;
  int          snr_count;
  int          snr_log2;
  longint      signal_sum;
  longint      error_sum;
  real         target_signal_sum;
  real         target_error_sum;
  logic        publish_due       [        PLAN];
  snr_result_t publish           [        PLAN];
  snr_result_t result;
  snr_result_t snap_result;

  // Histogram
  hist_state_e phase;
  int          phase_timer;
  int          bin_count         [   HIST_BINS];
  int          run_base;
  int          run_shift;
  int          run_log2;
  int          run_first;
  int          run_last;
  int          run_stride;
  int          run_position;
  longint      run_taken;
  int          index;
  int          expect_data;

  // Coverage
  int          cycle;
  int          runs;
  int          restarts;
  int          reset_runs;
  int          bins_checked;
  int          db_checks;
  int          windows;
  int          snapshots;
  int          clear_hits;
  int          both_hits;
  int          saturated_clears;
  int          unseen;
  longint      disagreements;
  int          top_hits;
  int          bottom_hits;
  int          at_limit          [MON_COUNTERS];
  real         worst_db;
  real         worst_target;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic bit reset_low(input int at);
    for (int i = 0; i < RESET_COUNT; i++) begin
      if (at >= RESET_START[i] && at < RESET_START[i] + RESET_LEN[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic int level_of(input int symbol);
    return 2 * symbol - 3;
  endfunction

  function automatic int target_of(input int scale, input int alpha, input int current,
                                   input int previous);
    int product;
    product = scale * (256 * level_of(current) + alpha * level_of(previous));
    return (product + 128) >>> 8;
  endfunction

  function automatic real real_target(input int scale, input int alpha, input int current,
                                      input int previous);
    return real'(scale) *
        (real'(level_of(current)) + real'(alpha) / 256.0 * real'(level_of(previous)));
  endfunction

  function automatic int clamp_y(input int value);
    if (value > 511) return 511;
    if (value < -512) return -512;
    return value;
  endfunction

  function automatic int bin_of(input int y, input int base, input int shift);
    int offset;
    offset = y - base;
    if (offset < 0) return 0;
    offset = offset >>> shift;
    return offset > HIST_BINS - 1 ? HIST_BINS - 1 : offset;
  endfunction

  function automatic int clamp_position(input int value);
    return value > LANES - 1 ? LANES - 1 : value;
  endfunction

  function automatic real decibels(input real signal, input real error);
    return 10.0 * $log10(signal / error);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus of the current cycle
  // ---------------------------------------------------------------------------
  logic                             in_rst_n;
  vector_t                          in_early;
  vector_t                          in_late;
  logic                             in_mlse;
  logic      [LANES-1:0]            in_rel;
  int                               in_merges;
  logic                             in_relock;
  logic                             in_los;
  int                               in_scale;
  int                               in_alpha;
  hist_cfg_t                        in_cfg;
  int                               in_snr_log2;
  logic                             in_start;
  logic                             in_snapshot;
  logic                             in_clear;
  logic                             in_index_write;
  int                               in_index_data;
  logic                             in_data_read;
  int                               noise;
  logic      [SYM_W-1:0]            early_carry;

  // Histogram host: start, wait for DONE, read every bin at APB pace
  typedef enum int {
    HOST_GAP,
    HOST_WAIT,
    HOST_SEEK,
    HOST_READ
  } host_e;
  host_e host;
  int    host_timer;
  int    host_reads;
  logic  host_restart;

  function automatic int noise_sample();
    int sum;
    sum = 0;
    for (int i = 0; i < 4; i++) sum += pick(-noise, noise);
    return sum / 2;
  endfunction

  task automatic next_cfg();
    case ($urandom_range(
        0, 3
    ))
      0: in_cfg.base = Y_W'(pick(-512, 511));
      1: in_cfg.base = Y_W'(-128);
      default: in_cfg.base = Y_W'(pick(-300, -100));
    endcase
    in_cfg.shift = HIST_SHIFT_W'(pick(0, 3) == 0 ? pick(0, 7) : pick(0, 2));
    case ($urandom_range(
        0, 5
    ))
      0: in_cfg.log2 = HIST_LOG2_W'(0);
      1: in_cfg.log2 = HIST_LOG2_W'(pick(1, 4));
      2: in_cfg.log2 = HIST_LOG2_W'(11);
      default: in_cfg.log2 = HIST_LOG2_W'(pick(7, 10));
    endcase
    in_cfg.first  = POSITION_FIELD'(pick(0, 3) == 0 ? pick(0, 255) : pick(0, LANES - 1));
    in_cfg.last   = POSITION_FIELD'(pick(0, 3) == 0 ? pick(0, 255) : pick(0, LANES - 1));
    in_cfg.stride = POSITION_FIELD'(pick(0, 5) == 0 ? pick(0, 255) : pick(1, 5));
  endtask

  task automatic drive_host(input int at);
    bit long_run;
    in_start       = 1'b0;
    in_index_write = 1'b0;
    in_data_read   = 1'b0;

    // a long run is started shortly before each later reset, which ends it
    long_run       = 1'b0;
    for (int i = 1; i < RESET_COUNT; i++) begin
      if (at == RESET_START[i] - RESET_LEAD) long_run = 1'b1;
    end
    if (long_run) begin
      host       = HOST_GAP;
      host_timer = 0;
    end

    case (host)
      HOST_GAP: begin
        if (host_timer > 0) begin
          host_timer--;
        end else begin
          next_cfg();
          if (long_run) in_cfg.log2 = HIST_LOG2_W'(11);
          in_start     = 1'b1;
          host         = HOST_WAIT;
          host_restart = ($urandom_range(0, 3) == 0);
          host_timer   = pick(150, 400);
        end
      end
      HOST_WAIT: begin
        // a second start part way through, or a read that must return 0
        if (host_restart && host_timer > 0 && --host_timer == 0) begin
          next_cfg();
          in_start = 1'b1;
          restarts++;
        end else if (phase == HIST_DONE) begin
          host       = HOST_SEEK;
          host_reads = 0;
        end else if (phase == HIST_IDLE) begin
          // a lane reset ended the run
          host       = HOST_GAP;
          host_timer = 0;
          reset_runs++;
        end else if ($urandom_range(0, 99) == 0) begin
          in_data_read = 1'b1;
        end
      end
      HOST_SEEK: begin
        in_index_write = 1'b1;
        in_index_data  = pick(0, 3) == 0 ? pick(0, HIST_BINS - 1) : 0;
        host           = HOST_READ;
        host_timer     = 1;
      end
      HOST_READ: begin
        // APB pace: one access phase every other cycle
        if (host_timer > 0) begin
          host_timer--;
        end else begin
          in_data_read = 1'b1;
          host_timer   = pick(1, 3);
          host_reads++;
          if (host_reads == HIST_BINS + 4) begin
            host       = HOST_GAP;
            host_timer = pick(0, 300);
            runs++;
          end
        end
      end
      default: host = HOST_GAP;
    endcase
  endtask

  task automatic drive(input int at);
    vector_t past;
    logic    seen;
    int      flip_odds;
    logic    clean;
    int      current;
    int      previous;

    in_rst_n = !reset_low(at);

    // target and signal conditions
    if ($urandom_range(0, 499) == 0) begin
      in_scale = pick(0, 7) == 0 ? (1 << SCALE_W) - 1 : pick(20, 200);
      in_alpha = pick(0, 3) == 0 ? (1 << ALPHA_W) - 1 : pick(0, 200);
    end
    if ($urandom_range(0, 999) == 0) noise = pick(2, 40);
    if ($urandom_range(0, 2999) == 0) in_snr_log2 = pick(0, 4) == 0 ? pick(0, 3) : pick(4, 10);
    if (at >= SILENT_START && at < SILENT_STOP) in_scale = 0;
    if (at >= CLEAN_START && at < CLEAN_STOP + TAP_DISTANCE) begin
      in_scale    = 64;
      in_alpha    = 32;
      in_snr_log2 = 6;
    end

    // early tap: symbols, and outputs near their targets
    in_early.valid = $urandom_range(0, 19) != 0;
    previous = int'(early_carry);
    for (int p = 0; p < LANES; p++) begin
      current = pick(0, 3);
      in_early.sym[p] = SYM_W'(current);
      if (at >= CLEAN_START && at < CLEAN_STOP) begin
        in_early.y[p] = Y_W'(clamp_y(target_of(in_scale, in_alpha, current, previous)));
      end else begin
        in_early.y[p] =
            Y_W'(clamp_y(target_of(in_scale, in_alpha, current, previous) + noise_sample()));
      end
      previous = current;
    end
    early_carry = in_early.sym[LANES-1];

    // late tap: the early vector of TAP_DISTANCE cycles ago, with MLSE changes
    past = ring[(at-TAP_DISTANCE+RING)%RING];
    seen = at >= TAP_DISTANCE && past.valid && at - TAP_DISTANCE > last_reset;
    in_late = past;
    in_late.valid = seen;
    flip_odds = (at >= PRELOAD_AT && at < SATURATE_END) ? 4 : 49;
    clean = at >= CLEAN_START && at < CLEAN_STOP + TAP_DISTANCE;
    in_mlse = $urandom_range(0, 9) < 7;
    if (in_mlse && !clean) begin
      for (int p = 0; p < LANES; p++) begin
        if ($urandom_range(0, flip_odds) == 0) in_late.sym[p] = SYM_W'($urandom);
      end
    end
    if (!seen && !clean && $urandom_range(0, 29) == 0) begin
      in_late.valid = 1'b1;
      for (int p = 0; p < LANES; p++) in_late.sym[p] = SYM_W'($urandom);
    end
    for (int p = 0; p < LANES; p++) in_rel[p] = $urandom_range(0, 9) != 0;

    // input events, dense through the saturation window
    if (at >= PRELOAD_AT && at < SATURATE_END) begin
      in_merges = pick(0, MERGE_MAX);
      in_relock = $urandom_range(0, 1) == 0;
      in_los    = $urandom_range(0, 1) == 0;
    end else begin
      in_merges = $urandom_range(0, 3) == 0 ? pick(1, MERGE_MAX) : 0;
      in_relock = $urandom_range(0, 49) == 0;
      in_los    = $urandom_range(0, 99) == 0;
    end

    // commands
    in_snapshot = $urandom_range(0, 29) == 0;
    in_clear    = $urandom_range(0, 399) == 0;
    if ($urandom_range(0, 1999) == 0) begin
      in_snapshot = 1'b1;
      in_clear    = 1'b1;
    end
    if (at >= PRELOAD_AT && at < SATURATE_END) begin
      in_clear    = at == SATURATE_CLEAR_AT;
      in_snapshot = in_snapshot || at == SATURATE_CLEAR_AT;
    end
    drive_host(at);

    // apply
    rst_n           = in_rst_n;
    early_tap.valid = in_early.valid;
    early_tap.mlse  = 1'($urandom);
    early_tap.y     = in_early.y;
    early_tap.sym   = in_early.sym;
    early_tap.rel   = LANES'({LANES / 16{16'($urandom)}});
    late_tap.valid  = in_late.valid;
    late_tap.mlse   = in_mlse;
    late_tap.y      = in_late.y;
    late_tap.sym    = in_late.sym;
    late_tap.rel    = in_rel;
    merges          = MERGE_W'(in_merges);
    relock          = in_relock;
    los_event       = in_los;
    target.scale    = SCALE_W'(in_scale);
    target.alpha    = ALPHA_W'(in_alpha);
    target.acquire  = 1'b0;
    csr.hist_cfg    = in_cfg;
    csr.snr_log2    = SNR_LOG2_W'(in_snr_log2);
    csr.hist_start  = in_start;
    csr.snapshot    = in_snapshot;
    csr.clear       = in_clear;
    csr.index_write = in_index_write;
    csr.index_data  = HIST_BIN_W'(in_index_data);
    csr.data_read   = in_data_read;
  endtask

  // ---------------------------------------------------------------------------
  // Model of the edge ending a cycle
  // ---------------------------------------------------------------------------
  task automatic model_counters(input int at);
    logic seen;
    int   low_rel;
    int   differ;

    // snapshot of the values before the edge
    if (!in_rst_n) begin
      foreach (snap[i]) snap[i] = 0;
    end else if (in_snapshot) begin
      foreach (snap[i]) snap[i] = live[i];
      snapshots++;
    end

    if (!in_rst_n) begin
      foreach (live[i]) live[i] = 0;
      for (int k = at + 1; k <= at + VECTOR_LAG; k++) begin
        foreach (live[i]) add_at[k][i] = 0;
      end
      return;
    end

    if (in_clear) begin
      for (int i = 0; i < MON_COUNTERS; i++) begin
        if (add_at[at][i] != 0) begin
          clear_hits++;
          if (in_snapshot) both_hits++;
          break;
        end
      end
      if (live[CNT_VECTORS] == COUNT_MAX) saturated_clears++;
      foreach (live[i]) live[i] = 0;
    end else begin
      foreach (live[i]) begin
        live[i] += add_at[at][i];
        if (live[i] > COUNT_MAX) live[i] = COUNT_MAX;
        if (live[i] == COUNT_MAX) at_limit[i]++;
      end
    end

    // increments of this cycle
    if (in_late.valid) begin
      seen = at >= TAP_DISTANCE && ring[(at-TAP_DISTANCE+RING)%RING].valid &&
          at - TAP_DISTANCE > last_reset;
      if (!seen) unseen++;
      low_rel = 0;
      differ  = 0;
      for (int p = 0; p < LANES; p++) begin
        if (!in_rel[p]) low_rel++;
        if (in_late.sym[p] != ring[(at-TAP_DISTANCE+RING)%RING].sym[p]) differ++;
      end
      add_at[at+VECTOR_LAG][CNT_VECTORS] += 1;
      add_at[at+VECTOR_LAG][CNT_LOW_REL] += longint'(low_rel);
      if (in_mlse && seen) begin
        add_at[at+VECTOR_LAG][CNT_MLSE_VECTORS] += 1;
        add_at[at+VECTOR_LAG][CNT_DISAGREE] += longint'(differ);
        disagreements += longint'(differ);
      end
    end
    add_at[at+EVENT_LAG][CNT_MERGES] += longint'(in_merges);
    add_at[at+EVENT_LAG][CNT_RELOCKS] += longint'(in_relock);
    add_at[at+EVENT_LAG][CNT_LOS_EVENTS] += longint'(in_los);
  endtask

  task automatic model_snr(input int at);
    int  current;
    int  previous;
    int  level;
    int  error;
    real exact;

    if (!in_rst_n) begin
      snap_result = '{0, 0, 0.0, 0.0, 0, 0};
    end else if (in_snapshot) begin
      snap_result = result;
    end

    if (!in_rst_n) begin
      snr_position = 1;
      snr_count = 0;
      signal_sum = 0;
      error_sum = 0;
      target_signal_sum = 0.0;
      target_error_sum = 0.0;
      result = '{0, 0, 0.0, 0.0, 0, 0};
      for (int k = at + 1; k <= at + SNR_LAG; k++) publish_due[k] = 1'b0;
      return;
    end

    if (publish_due[at]) begin
      publish[at].windows = (result.windows + 1) % (1 << SNR_WINDOWS_W);
      result = publish[at];
      windows++;
    end

    if (!in_late.valid) return;
    current = int'(in_late.sym[snr_position]);
    previous = int'(in_late.sym[snr_position-1]);
    level = target_of(in_scale, in_alpha, current, previous);
    error = int'(signed'(in_late.y[snr_position])) - level;
    exact = real_target(in_scale, in_alpha, current, previous);
    signal_sum += longint'(level) * longint'(level);
    error_sum += longint'(error) * longint'(error);
    target_signal_sum += exact * exact;
    target_error_sum += (real'(signed'(in_late.y[snr_position])) - exact) ** 2;
    if (snr_count == 0) begin
      snr_log2 = in_snr_log2 < SNR_LOG2_MIN ? SNR_LOG2_MIN :
          in_snr_log2 > SNR_LOG2_MAX ? SNR_LOG2_MAX : in_snr_log2;
    end
    snr_count++;
    if (snr_count == 1 << snr_log2) begin
      publish_due[at+SNR_LAG] = 1'b1;
      publish[at+SNR_LAG] = '{
          signal_sum,
          error_sum,
          target_signal_sum,
          target_error_sum,
          snr_count,
          0
      };
      snr_count = 0;
      signal_sum = 0;
      error_sum = 0;
      target_signal_sum = 0.0;
      target_error_sum = 0.0;
    end
    snr_position = snr_position == LANES - 1 ? 1 : snr_position + 1;
  endtask

  task automatic model_hist(input int at);
    int read_index;
    read_index = index;

    if (!in_rst_n) begin
      phase = HIST_IDLE;
      index = 0;
      expect_data = 0;
      return;
    end

    if (in_start) begin
      phase        = HIST_CLEAR;
      phase_timer  = SWEEP_CYCLES;
      run_base     = int'(signed'(in_cfg.base));
      run_shift    = int'(in_cfg.shift);
      run_log2     = int'(in_cfg.log2);
      run_first    = clamp_position(int'(in_cfg.first));
      run_last     = clamp_position(int'(in_cfg.last));
      run_stride   = int'(in_cfg.stride);
      run_position = run_first;
      run_taken    = 0;
      foreach (bin_count[b]) bin_count[b] = 0;
    end else begin
      case (phase)
        HIST_CLEAR: begin
          if (--phase_timer == 0) phase = HIST_COLLECT;
        end
        HIST_COLLECT: begin
          if (in_early.valid) begin
            bin_count[bin_of(int'(signed'(in_early.y[run_position])), run_base, run_shift)]++;
            run_position = run_position + run_stride > run_last ? run_first :
                run_position + run_stride;
            run_taken++;
            if (run_taken == longint'(1) << run_log2) begin
              phase       = HIST_FLUSH;
              phase_timer = FLUSH_CYCLES;
            end
          end
        end
        HIST_FLUSH: begin
          if (--phase_timer == 0) phase = HIST_DONE;
        end
        default: begin
        end
      endcase
    end

    if (in_index_write) index = in_index_data;
    else if (in_data_read) index = (index + 1) % HIST_BINS;
    expect_data = phase == HIST_DONE ? bin_count[read_index] : 0;
  endtask

  // ---------------------------------------------------------------------------
  // Checks of one cycle
  // ---------------------------------------------------------------------------
  task automatic check_db();
    real reference;
    real target_reference;
    real seen;
    int  db;

    db = int'(signed'(csr.snr_db));
    if (snap_result.windows == 0 && snap_result.signal == 0 && snap_result.error == 0) begin
      if (db != 0) $fatal(1, "snr_db cycle %0d: %0d read_index any window", cycle, db);
      return;
    end
    if (snap_result.error == 0) begin
      if (db != DB_MAX) $fatal(1, "snr_db cycle %0d: %0d without error power", cycle, db);
      top_hits++;
      return;
    end
    if (snap_result.signal == 0) begin
      if (db != DB_MIN) $fatal(1, "snr_db cycle %0d: %0d without signal power", cycle, db);
      bottom_hits++;
      return;
    end
    reference = decibels(real'(snap_result.signal), real'(snap_result.error));
    seen = real'(db) / 256.0;
    if (reference > real'(DB_MAX) / 256.0) reference = real'(DB_MAX) / 256.0;
    if (reference < real'(DB_MIN) / 256.0) reference = real'(DB_MIN) / 256.0;
    if ((seen - reference) > DB_LIMIT || (reference - seen) > DB_LIMIT) begin
      $fatal(1, "snr_db cycle %0d: %f dB, double precision %f dB (S %0d E %0d)", cycle, seen,
             reference, snap_result.signal, snap_result.error);
    end
    if ((seen - reference) > worst_db) worst_db = seen - reference;
    if ((reference - seen) > worst_db) worst_db = reference - seen;

    // Against unrounded targets the rounding of t adds a bias and a random
    // cross term, so only long windows with some noise are compared.
    if (snap_result.target_error > TARGET_NOISE * real'(snap_result.samples) &&
        snap_result.samples >= TARGET_SAMPLES) begin
      target_reference = decibels(snap_result.target_signal, snap_result.target_error);
      if ((seen - target_reference) > TARGET_LIMIT || (target_reference - seen) > TARGET_LIMIT)
      begin
        $fatal(1, "snr_db cycle %0d: %f dB, unrounded targets %f dB (S %0d %f E %0d %f n %0d)",
               cycle, seen, target_reference, snap_result.signal, snap_result.target_signal,
               snap_result.error, snap_result.target_error, snap_result.samples);
      end
      if ((seen - target_reference) > worst_target) worst_target = seen - target_reference;
      if ((target_reference - seen) > worst_target) worst_target = target_reference - seen;
    end
    db_checks++;
  endtask

  task automatic check();
    for (int i = 0; i < MON_COUNTERS; i++) begin
      if (csr.counters[i] !== COUNT_W'(snap[i])) begin
        $fatal(1, "counter %0d cycle %0d: expected %0d seen %0d", i, cycle, snap[i],
               csr.counters[i]);
      end
    end
    if (csr.snr_signal !== SNR_SUM_W'(snap_result.signal) ||
        csr.snr_error !== SNR_SUM_W'(snap_result.error) ||
        csr.snr_windows !== SNR_WINDOWS_W'(snap_result.windows)) begin
      $fatal(1, "snr cycle %0d: expected S %0d E %0d windows %0d, seen %0d %0d %0d", cycle,
             snap_result.signal, snap_result.error, snap_result.windows, csr.snr_signal,
             csr.snr_error, csr.snr_windows);
    end
    check_db();
    if (csr.hist_state !== phase) begin
      $fatal(1, "hist_state cycle %0d: expected %s seen %s", cycle, phase.name(),
             csr.hist_state.name());
    end
    if (csr.hist_index !== HIST_BIN_W'(index)) begin
      $fatal(1, "hist_index cycle %0d: expected %0d seen %0d", cycle, index, csr.hist_index);
    end
    if (csr.hist_data !== COUNT_W'(expect_data)) begin
      $fatal(1, "hist_data cycle %0d: expected %0d seen %0d", cycle, expect_data, csr.hist_data);
    end
    if (phase == HIST_DONE && in_data_read) bins_checked++;
  endtask

  // Live counters are written between edges and the model takes the same
  // values. The deposit only raises them, so the bound checker stays on.
  task automatic preload_counters();
    for (int i = 0; i < MON_COUNTERS; i++) begin
      live[i] = COUNT_MAX - PRELOAD_BELOW + longint'(i);
      dut.u_counters.live_q[i] = COUNT_W'(live[i]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------
  initial begin
    last_reset = 0;
    foreach (live[i]) begin
      live[i] = 0;
      snap[i] = 0;
      at_limit[i] = 0;
    end
    for (int k = 0; k < PLAN; k++) begin
      foreach (live[i]) add_at[k][i] = 0;
      publish_due[k] = 1'b0;
    end
    for (int k = 0; k < RING; k++) ring[k].valid = 1'b0;
    result = '{0, 0, 0.0, 0.0, 0, 0};
    snap_result = result;
    snr_position = 1;
    snr_count = 0;
    signal_sum = 0;
    error_sum = 0;
    target_signal_sum = 0.0;
    target_error_sum = 0.0;
    phase = HIST_IDLE;
    index = 0;
    expect_data = 0;
    runs = 0;
    restarts = 0;
    reset_runs = 0;
    bins_checked = 0;
    db_checks = 0;
    windows = 0;
    snapshots = 0;
    clear_hits = 0;
    both_hits = 0;
    saturated_clears = 0;
    unseen = 0;
    disagreements = 0;
    top_hits = 0;
    bottom_hits = 0;
    worst_db = 0.0;
    worst_target = 0.0;
    in_scale = 64;
    in_alpha = 0;
    in_snr_log2 = 6;
    noise = 12;
    early_carry = '0;
    host = HOST_GAP;
    host_timer = 200;
    in_cfg = '0;
    in_index_data = 0;

    cycle = 0;
    drive(0);
    while (cycle < CYCLES) begin
      // the model follows the edge ending this cycle
      model_counters(cycle);
      model_snr(cycle);
      model_hist(cycle);
      if (!in_rst_n) last_reset = cycle;
      ring[cycle%RING] = in_early;
      @(posedge clk);
      @(negedge clk);
      cycle++;
      if (cycle == PRELOAD_AT) preload_counters();
      check();
      drive(cycle);
    end

    $display("tb_monitor: LANES %0d, histogram runs %0d, restarts %0d, %s %0d, bins read %0d",
             LANES, runs, restarts, "runs ended by a reset", reset_runs, bins_checked);
    $display(
        "tb_monitor: SNR windows %0d, dB checks %0d, worst error %f dB against the sums, %f %s",
        windows, db_checks, worst_db, worst_target, "against unrounded targets");
    $display("tb_monitor: snapshots %0d, clears on an increment %0d (with snapshot %0d), %s %0d",
             snapshots, clear_hits, both_hits, "clears at the limit", saturated_clears);
    $display("tb_monitor: disagreements %0d, late vectors without an early copy %0d",
             disagreements, unseen);
    $display("tb_monitor: SNR at the upper limit %0d cycles, at the lower limit %0d cycles",
             top_hits, bottom_hits);
    for (int i = 0; i < MON_COUNTERS; i++) begin
      if (at_limit[i] == 0) $fatal(1, "counter %0d never reached its limit", i);
    end
    if (runs < MIN_RUNS || restarts < MIN_RESTARTS || bins_checked < MIN_BINS ||
        db_checks < MIN_DB_CHECKS || windows < MIN_WINDOWS || snapshots < MIN_SNAPSHOTS ||
        reset_runs < RESET_COUNT - 1 || clear_hits < MIN_CLEAR_HITS || both_hits < MIN_BOTH || saturated_clears != 1 ||
        disagreements < longint'(MIN_DISAGREE) || unseen < MIN_UNSEEN || top_hits == 0 ||
        bottom_hits == 0) begin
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
