// =============================================================================
// dm_monitor_pkg.sv : monitor widths, states and counter indices
// =============================================================================

package dm_monitor_pkg;

  import dm_pkg::*;

  // ---------------------------------------------------------------------------
  // Histogram
  // ---------------------------------------------------------------------------
  localparam int HIST_BINS = 256;
  localparam int HIST_BIN_W = $clog2(HIST_BINS);
  localparam int HIST_PAIR = 2;  // bins per RAM word
  localparam int HIST_WORDS = HIST_BINS / HIST_PAIR;
  localparam int HIST_WORD_W = $clog2(HIST_WORDS);
  localparam int HIST_SHIFT_W = 3;  // bin width 2**SHIFT
  localparam int HIST_LOG2_W = 5;  // window of 2**LOG2 samples
  localparam int HIST_REMAIN_W = (1 << HIST_LOG2_W) - 1;
  localparam int HIST_FLUSH_CYCLES = 3;  // RAM writes still in flight after the last sample
  localparam int POSITION_FIELD = 8;  // position fields of the registers

  typedef enum logic [2:0] {
    HIST_IDLE    = 3'd0,
    HIST_CLEAR   = 3'd1,
    HIST_COLLECT = 3'd2,
    HIST_FLUSH   = 3'd3,
    HIST_DONE    = 3'd4
  } hist_state_e;

  typedef struct packed {
    logic [Y_W-1:0]            base;    // signed lower edge of bin 0
    logic [HIST_SHIFT_W-1:0]   shift;
    logic [HIST_LOG2_W-1:0]    log2;
    logic [POSITION_FIELD-1:0] first;
    logic [POSITION_FIELD-1:0] last;
    logic [POSITION_FIELD-1:0] stride;
  } hist_cfg_t;

  // ---------------------------------------------------------------------------
  // SNR estimate
  // ---------------------------------------------------------------------------
  localparam int SNR_LOG2_W = 5;
  localparam int SNR_LOG2_MIN = 4;  // keeps window ends apart by more than the dB pipeline
  localparam int SNR_LOG2_MAX = 24;
  localparam int SNR_LEVEL_W = 12;  // 256 a + alpha a', signed
  localparam int SNR_TARGET_W = 13;  // t, signed, |t| <= 3060
  localparam int SNR_ERROR_W = 14;  // y - t, signed
  localparam int SNR_TERM_W = 24;  // t**2 and (y - t)**2
  localparam int SNR_SUM_W = SNR_TERM_W + SNR_LOG2_MAX;
  localparam int SNR_DB_W = 16;  // signed, 1/256 dB
  localparam int SNR_DB_FRAC = 8;
  localparam int SNR_WINDOWS_W = 16;

  // Piecewise-linear log2 over 16 segments of the mantissa
  localparam int LOG2_FRAC = 16;
  localparam int LOG2_INT_W = $clog2(SNR_SUM_W);
  localparam int LOG2_W = LOG2_INT_W + LOG2_FRAC;
  localparam int LOG2_SEG_W = 4;
  localparam int LOG2_INTERP_W = 12;
  localparam int LOG2_SLOPE_W = 13;

  // 10 log10(2) with 16 fraction bits
  localparam int DB_PER_OCTAVE = 197283;
  localparam int DB_PER_OCTAVE_W = 18;

  // ---------------------------------------------------------------------------
  // Per-vector counts, summed in groups of 32 positions
  // ---------------------------------------------------------------------------
  localparam int COMPARE_GROUP = 32;
  localparam int COMPARE_GROUP_W = $clog2(COMPARE_GROUP) + 1;

  // ---------------------------------------------------------------------------
  // Event counters, in snapshot order
  // ---------------------------------------------------------------------------
  localparam int CNT_VECTORS = 0;
  localparam int CNT_LOW_REL = 1;
  localparam int CNT_MLSE_VECTORS = 2;
  localparam int CNT_DISAGREE = 3;
  localparam int CNT_MERGES = 4;
  localparam int CNT_RELOCKS = 5;
  localparam int CNT_LOS_EVENTS = 6;
  localparam int MON_COUNTERS = 7;

endpackage
