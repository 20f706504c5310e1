// =============================================================================
// dm_pkg.sv : lane widths, latencies, types and tie rules
// =============================================================================

package dm_pkg;

  // ---------------------------------------------------------------------------
  // Lane geometry
  // ---------------------------------------------------------------------------
  localparam int LANE_WIDTH_DEFAULT = 224;
  localparam int SLICES             = 32;
  localparam int SLICE_W            = $clog2(SLICES);
  localparam int MLSE_BLOCK         = 32;

  // ---------------------------------------------------------------------------
  // ADC port and ingress arithmetic
  // ---------------------------------------------------------------------------
  localparam int SAMPLE_W   = 8;   // signed ADC code
  localparam int OFFSET_W   = 8;   // signed, half-LSB units
  localparam int GAIN_W     = 10;  // unsigned, 1.0 = 512
  localparam int GAIN_FRAC  = 9;
  localparam int GAIN_UNITY = 512;
  localparam int TRIM_W     = 6;   // signed, 1/1024 UI per step
  localparam int PI_W       = 7;   // 128 codes per UI
  localparam int FREQ_W     = 16;  // frequency integrator F, signed, 2**-12 code per cycle

  // Loss-of-signal measure (mean absolute sample over one window)
  localparam int LOS_LEVEL_W = 8;
  localparam int LOS_WIN_W   = 4;   // window is 2**WIN_LOG2 cycles
  localparam int LOS_COUNT_W = 8;

  // ---------------------------------------------------------------------------
  // FFE
  // ---------------------------------------------------------------------------
  localparam int TAPS      = 32;
  localparam int CURSOR_W  = $clog2(TAPS);
  localparam int COEF_W    = 10;  // signed, 1.0 = 256
  localparam int COEF_FRAC = 8;
  localparam int Y_W       = 10;  // signed FFE output
  localparam int FFE_SHIFT = 6;   // y = sat(round(sum / 2**FFE_SHIFT))
  localparam int FFE_SUM_W = SAMPLE_W + COEF_W + $clog2(TAPS);

  // ---------------------------------------------------------------------------
  // Symbols and decisions
  // ---------------------------------------------------------------------------
  localparam int SYM_W = 2;

  // PAM4 level index: 0 = -3, 1 = -1, 2 = +1, 3 = +3
  typedef logic [SYM_W-1:0] sym_t;

  localparam sym_t SYM_M3 = 2'd0;
  localparam sym_t SYM_M1 = 2'd1;
  localparam sym_t SYM_P1 = 2'd2;
  localparam sym_t SYM_P3 = 2'd3;

  localparam int SCALE_W  = 9;   // target level scale L, unsigned, y units
  localparam int MARGIN_W = 9;   // slicer reliability margin, y units

  // ---------------------------------------------------------------------------
  // MLSE
  // ---------------------------------------------------------------------------
  localparam int MLSE_STATES    = 4;
  localparam int MLSE_WARMUP    = 16;
  localparam int MLSE_TRACEBACK = 16;
  localparam int MLSE_STEPS     = MLSE_WARMUP + MLSE_BLOCK + MLSE_TRACEBACK;
  localparam int MLSE_PM_W      = 13;  // modulo path metric, four states
  localparam int MLSE_BM_W      = 11;  // branch metric, below 2**(PM_W-2)
  localparam int MLSE_BM_MAX    = (1 << MLSE_BM_W) - 1;
  localparam int MLSE_DIFF_W    = 7;   // |y - level| saturates at 127
  localparam int MLSE_SHIFT_W   = 3;   // branch metric right shift
  localparam int MLSE_MARGIN_W  = MLSE_BM_W;

  typedef struct packed {
    logic [MLSE_MARGIN_W-1:0]  margin;
    logic [MLSE_SHIFT_W-1:0]   bm_shift;
  } mlse_cfg_t;

  // Eight-state build on the two-tap target
  localparam int MLSE_WIDE_STATES  = 8;
  localparam int MLSE_WIDE_PM_W    = 14;  // 3 * BM_MAX below 2**(PM_W-1)
  localparam int MLSE_WIDE_ENTRIES = 64;  // index 16*current + 4*previous + one before

  function automatic int mlse_pm_width(input int states);
    return states == MLSE_WIDE_STATES ? MLSE_WIDE_PM_W : MLSE_PM_W;
  endfunction

  function automatic int mlse_entries(input int states);
    return states == MLSE_WIDE_STATES ? MLSE_WIDE_ENTRIES : MLSE_STATES * MLSE_STATES;
  endfunction

  // ---------------------------------------------------------------------------
  // Level estimator
  // ---------------------------------------------------------------------------
  localparam int LEVEL_ENTRIES = 16;  // index 4*current + previous
  localparam int LEVEL_INDEX_W = $clog2(LEVEL_ENTRIES);
  localparam int LEVEL_FRAC    = 6;
  localparam int LEVEL_ACC_W   = Y_W + LEVEL_FRAC;
  localparam int LEVEL_STEP_W  = 3;
  localparam int ALPHA_W       = 8;   // target alpha, 256 = 1.0
  localparam int BETA_W        = 8;   // target beta, signed, 256 = 1.0
  localparam int LEVEL_WIDE_INDEX_W = $clog2(MLSE_WIDE_ENTRIES);

  // ---------------------------------------------------------------------------
  // Clock recovery
  // ---------------------------------------------------------------------------
  localparam int PHASE_FRAC       = 12;
  localparam int PHASE_W          = PI_W + PHASE_FRAC;  // phase accumulator PH
  localparam int CDR_LOG2_W       = 3;
  localparam int CDR_LOG2_MAX     = 4;                  // update every 16 cycles at most
  localparam int CDR_UCOUNT_W     = 4;
  localparam int CDR_STEP_W       = 6;                  // MAX_STEP, at most 63
  localparam int CDR_GAIN_W       = 5;                  // gains are right shifts
  localparam int CDR_OFFSET_W     = 16;
  localparam int CDR_DET_LATENCY  = 6;                  // det(c) joins the sum at edge c + 6
  localparam int CDR_DET_SHIFT    = 6;                  // y times level, back to y units

  typedef struct packed {
    logic                     freeze;
    logic [CDR_LOG2_W-1:0]    update_log2;
    logic [CDR_STEP_W-1:0]    max_step;
    logic [CDR_GAIN_W-1:0]    kp_acq;
    logic [CDR_GAIN_W-1:0]    ki_acq;
    logic [CDR_GAIN_W-1:0]    kp_trk;
    logic [CDR_GAIN_W-1:0]    ki_trk;
    logic [CDR_OFFSET_W-1:0]  offset;
  } cdr_cfg_t;

  // ---------------------------------------------------------------------------
  // Adaptation
  // ---------------------------------------------------------------------------
  localparam int ADAPT_FRAC        = 16;
  localparam int ADAPT_ACC_W       = COEF_W + ADAPT_FRAC;   // tap accumulator CA[k]
  localparam int TARGET_FRAC       = 8;
  localparam int TARGET_SCALE_W    = SCALE_W + TARGET_FRAC; // LA
  localparam int TARGET_ALPHA_W    = ALPHA_W + TARGET_FRAC; // AA
  localparam int TARGET_BETA_W     = BETA_W + TARGET_FRAC;  // BA, signed
  localparam int ADAPT_MU_W        = 4;
  localparam int ADAPT_LOG2_W      = 4;
  localparam int ADAPT_COMMIT_MIN  = 6;                     // COMMIT_LOG2 floor
  localparam int ADAPT_TARGET_MAX  = 8;                     // MU_TARGET ceiling
  localparam int ADAPT_HOLD        = 64;                    // cycles without updates after a reload
  localparam int ADAPT_CAPTURE_AT  = 5;                     // window of v taken in cycle v + 5
  localparam int ADAPT_UPDATE_AT   = 60;                    // update of v in cycle v + 60
  localparam int ADAPT_WRITE_LAST  = TAPS;                  // m = 32 writes the cursor
  localparam int ADAPT_COMMIT_AT   = TAPS + 1;              // m = 33 requests the commit
  localparam int ADAPT_GEAR_W      = 8;                     // GEAR_TIME, in units of 256 cycles
  localparam int ADAPT_GEAR_UNIT   = 8;                     // log2 of that unit
  localparam int DITHER_RAMP       = 4;                     // alpha offset, in alpha LSB
  localparam int DITHER_SETTLE     = 256;                   // cycles before a count
  localparam int DITHER_COUNT      = 4096;                  // cycles of a count
  localparam int DITHER_POSITIONS  = 32;                    // positions counted per vector

  typedef struct packed {
    logic                       freeze;
    logic                       alpha_en;
    logic                       dither;
    logic [ADAPT_MU_W-1:0]      mu;
    logic [ADAPT_MU_W-1:0]      mu_target;
    logic [ADAPT_LOG2_W-1:0]    commit_log2;
    logic [ADAPT_MU_W-1:0]      gear_mu;
    logic [ADAPT_MU_W-1:0]      gear_target;
    logic [ADAPT_GEAR_W-1:0]    gear_time;
    logic [SCALE_W-1:0]         init_scale;
    logic [ALPHA_W-1:0]         init_alpha;
    logic [BETA_W-1:0]          init_beta;
  } adapt_cfg_t;

  // ---------------------------------------------------------------------------
  // Link sequencer
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    SEQ_DISABLED    = 3'd0,
    SEQ_WAIT_SIGNAL = 3'd1,
    SEQ_FREQ_SEARCH = 3'd2,
    SEQ_PHASE_LOCK  = 3'd3,
    SEQ_TRAIN       = 3'd4,
    SEQ_MLSE_ENABLE = 3'd5,
    SEQ_LOCKED      = 3'd6,
    SEQ_RANK        = 3'd7
  } seq_state_e;

  typedef enum logic [2:0] {
    CAUSE_NONE    = 3'd0,
    CAUSE_LOS     = 3'd1,
    CAUSE_SEARCH  = 3'd2,
    CAUSE_TIMEOUT = 3'd3,
    CAUSE_LOL     = 3'd4,
    CAUSE_HOST    = 3'd5
  } relock_cause_e;

  localparam int SEQ_WIN_W         = 4;
  localparam int SEQ_WIN_MIN       = 4;    // WIN_LOG2 floor
  localparam int SEQ_TIMER_W       = 16;
  localparam int SEQ_THRESH_W      = 16;
  localparam int SEQ_DRIFT_W       = 8;    // codes of proportional movement per window
  localparam int CDR_PROP_W        = PHASE_W + 1;  // P as the lock test sees it
  localparam int SEQ_BINS_W        = 4;
  localparam int SEQ_WINDOWS_W     = 8;
  localparam int SEQ_LOCK_POSITIONS = 32;  // positions 0 to 31 feed the lock test
  localparam int SEQ_MLSE_FILL     = 64;   // cycles from MLSE on to the path move
  localparam int SEQ_CDR_HOLD      = 64;   // cycles after the move with the detector at 0
  localparam int SEQ_TRACK_SHIFT   = 5;    // tracker gain, about 1/128 of the error per cycle

  // Preset list and ranking
  localparam int PRESETS          = 4;
  localparam int PRESET_INDEX_W   = $clog2(PRESETS);
  localparam int SEQ_RANK_COUNT_W = 3;
  localparam int SEQ_RANK_LOG2_W  = 4;
  localparam int SEQ_RANK_MIN     = 4;    // LOG2 floor
  localparam int SEQ_RANK_MAX     = 10;   // LOG2 ceiling
  localparam int SEQ_RANK_STEP_W  = 6;
  localparam int SEQ_SCORE_W      = 16;   // saturating

  typedef struct packed {
    logic                      auto_en;
    logic                      mlse;
    logic                      prbs_lol;
    logic                      track;        // L follows the mean |y| while acquiring
    logic [SEQ_WIN_W-1:0]      win_log2;
    logic [SEQ_DRIFT_W-1:0]    drift;
    logic [SEQ_THRESH_W-1:0]   thresh;
    logic [FREQ_W-1:0]         freq_step;
    logic [SEQ_BINS_W-1:0]     bin_count;
    logic [SEQ_WINDOWS_W-1:0]  dwell;
    logic [SEQ_WINDOWS_W-1:0]  lock_good;
    logic [SEQ_WINDOWS_W-1:0]  train;
    logic [SEQ_WINDOWS_W-1:0]  mlse_windows;
    logic [SEQ_WINDOWS_W-1:0]  phase_timeout;
    logic [SEQ_WINDOWS_W-1:0]  lol_count;
    logic [SEQ_RANK_COUNT_W-1:0] rank_count;
    logic [SEQ_RANK_LOG2_W-1:0]  rank_log2;
    logic [SEQ_RANK_STEP_W-1:0]  rank_step;
    logic [SEQ_THRESH_W-1:0]     early_thresh;
    logic [SEQ_WINDOWS_W-1:0]    early_start;
  } seq_cfg_t;

  // ---------------------------------------------------------------------------
  // Latency budget in lane cycles (ADC port to output beat)
  // ---------------------------------------------------------------------------
  localparam int INGRESS_LATENCY = 4;
  localparam int FFE_LATENCY     = 5;
  localparam int MLSE_LATENCY    = 50;  // FFE output to MLSE decisions
  localparam int PATH_LATENCY    = 1;
  localparam int DECODER_LATENCY = 2;
  localparam int STREAM_LATENCY  = 1;
  localparam int LANE_LATENCY    = INGRESS_LATENCY + FFE_LATENCY + MLSE_LATENCY +
                                   PATH_LATENCY + DECODER_LATENCY + STREAM_LATENCY;

  // Cycles from an APB access phase to the ADC vector it first applies to
  localparam int APPLY_DELAY = 2;

  // ---------------------------------------------------------------------------
  // Output stream
  // ---------------------------------------------------------------------------
  localparam int OUT_FIFO_DEPTH = 4;   // stall cycles absorbed per output enable
  localparam int OUT_OCC_W      = 3;
  localparam int TUSER_LOCK     = 0;   // offsets above the reliability flags
  localparam int TUSER_PATH     = 1;
  localparam int TUSER_GAP      = 2;
  localparam int TUSER_STATUS_W = 3;

  // ---------------------------------------------------------------------------
  // PRBS31 checker
  // ---------------------------------------------------------------------------
  localparam int PRBS_ORDER      = 31;
  localparam int PRBS_TAP        = 28;
  localparam int PRBS_LOCK_BEATS = 2;
  localparam int PRBS_BURST_W    = 9;

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = APB_DATA_W / 8;

  localparam int COUNT_W = 32;  // saturating event counters

  // ---------------------------------------------------------------------------
  // Coefficient sets and commits
  // ---------------------------------------------------------------------------
  typedef logic signed [COEF_W-1:0] coef_t;

  typedef struct packed {
    logic [CURSOR_W-1:0]          cursor;
    logic [TAPS-1:0][COEF_W-1:0]  coef;
  } coef_set_t;

  typedef enum logic [1:0] {
    OWNER_HOST  = 2'd0,
    OWNER_ADAPT = 2'd1
  } coef_owner_e;

  // Commit sources in priority order, highest first
  typedef enum logic [2:0] {
    COMMIT_NONE       = 3'd0,
    COMMIT_SEQ_PRESET = 3'd1,
    COMMIT_SEQ_SHADOW = 3'd2,
    COMMIT_HOST       = 3'd3,
    COMMIT_ADAPT      = 3'd4
  } commit_src_e;

  // ---------------------------------------------------------------------------
  // Configuration toward the units (active copies in the register file)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SLICES-1:0]                align;
    logic [SLICES-1:0][OFFSET_W-1:0]  offset;
    logic [SLICES-1:0][GAIN_W-1:0]    gain;
  } ingress_cfg_t;

  typedef struct packed {
    logic [LOS_LEVEL_W-1:0]  low;
    logic [LOS_LEVEL_W-1:0]  high;
    logic [LOS_WIN_W-1:0]    win_log2;
    logic [LOS_COUNT_W-1:0]  assert_count;
    logic [LOS_COUNT_W-1:0]  release_count;
  } los_cfg_t;

  typedef struct packed {
    logic                 derived;  // thresholds from the target scale
    logic                 follow;   // scale is the adapted L, not SCALE
    logic [Y_W-1:0]       thr_lo;
    logic [Y_W-1:0]       thr_mid;
    logic [Y_W-1:0]       thr_hi;
    logic [SCALE_W-1:0]   scale;
    logic [MARGIN_W-1:0]  margin;
  } slicer_cfg_t;

  typedef struct packed {
    logic                     precode_en;
    logic                     prbs_en;
    logic [PRBS_BURST_W-1:0]  burst;
  } decoder_cfg_t;

  // ---------------------------------------------------------------------------
  // Interrupt sources (bit positions in IRQ_STATUS)
  // ---------------------------------------------------------------------------
  localparam int IRQ_LOS_CHANGE  = 0;
  localparam int IRQ_PRBS_CHANGE = 1;
  localparam int IRQ_OUT_DROP    = 2;
  localparam int IRQ_COEF_REFUSE = 3;
  localparam int IRQ_COMMIT_DONE = 4;
  localparam int IRQ_LOCK_CHANGE = 5;
  localparam int IRQ_RELOCK      = 6;
  localparam int IRQ_W           = 7;

  // ---------------------------------------------------------------------------
  // Tie rules
  // ---------------------------------------------------------------------------
  // Rounding everywhere adds half an LSB and shifts right (ties toward +inf).
  // Slicer: y equal to a threshold decides the upper symbol.
  // Slicer reliability: set when the distance to the nearest threshold is at
  // least the margin.
  // MLSE compare: a <= b when (a - b) mod 2**PM_W, read as signed, is <= 0.
  // MLSE select and best state: the tree (0 against 1), (2 against 3), then
  // the two winners, keeping the left operand on a tie, so among equal
  // metrics the lower state index wins.
  // MLSE reliability: low margin when some losing candidate is less than the
  // margin above the winner, (c - c_win - margin) mod 2**PM_W negative.
  // MLSE merge check: an event when the four end-state tracebacks do not all
  // reach one state at the last decided step.
  // Eight-state MLSE: candidates in the order of their source states, the
  // same trees, and a best-state tree of pairs (0,1) (2,3) (4,5) (6,7), then
  // the pair winners two by two.
  // Eight-state target: t = round(L (256 a + alpha a' + beta a'') / 256),
  // beta = BA >>> TARGET_FRAC, 0 in a four-state build.
  // Level update: the sign of 2**LEVEL_FRAC * y - entry, zero when equal.
  // Adaptation error sign: sign(y - t), zero when equal.
  // Loop shifts: round(z / 2**k) adds 2**(k-1) and shifts right, k = 0 is z.

endpackage
