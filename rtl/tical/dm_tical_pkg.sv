// =============================================================================
// dm_tical_pkg.sv : TI-ADC calibration widths, settings and limits
// =============================================================================

package dm_tical_pkg;

  import dm_pkg::*;

  // verilog_format: off
  // ---------------------------------------------------------------------------
  // Period
  // ---------------------------------------------------------------------------
  localparam int TICAL_WIN_W       = 4;
  localparam int TICAL_WIN_MIN     = 4;    // WIN_LOG2 floor
  localparam int TICAL_WIN_MAX     = 15;
  localparam int TICAL_PROCESS     = 72;   // processing cycles after every accumulation
  localparam int TICAL_COUNT_W     = TICAL_WIN_MAX + 1;
  localparam int TICAL_STEP_W      = 3;    // step 2**STEP in state LSB

  // ---------------------------------------------------------------------------
  // Correction state, the port format with four fraction bits
  // ---------------------------------------------------------------------------
  localparam int TICAL_FRAC        = 4;
  localparam int TICAL_OFFSET_W    = OFFSET_W + TICAL_FRAC;
  localparam int TICAL_GAIN_W      = GAIN_W + TICAL_FRAC;
  localparam int TICAL_TRIM_W      = TRIM_W + TICAL_FRAC;

  // ---------------------------------------------------------------------------
  // Estimates
  // ---------------------------------------------------------------------------
  localparam int TICAL_LEVEL_W     = SAMPLE_W - 1;   // decision level L
  localparam int TICAL_ERROR_W     = SAMPLE_W + 2;   // x - L a
  localparam int TICAL_MAG_W       = SAMPLE_W;       // |x|, 0 to 128
  localparam int TICAL_ACC_W       = TICAL_ERROR_W + TICAL_WIN_MAX;
  localparam int TICAL_MAG_ACC_W   = TICAL_MAG_W + TICAL_WIN_MAX;
  localparam int TICAL_RECIP_W     = 13;             // round(4096 / n)
  localparam int TICAL_RECIP_SHIFT = 12;
  // verilog_format: on

  typedef struct packed {
    logic                     enable;
    logic                     freeze;
    logic                     offset_en;
    logic                     gain_en;
    logic                     skew_en;
    logic                     decided;
    logic [TICAL_WIN_W-1:0]   win_log2;
    logic [TICAL_STEP_W-1:0]  offset_step;
    logic [TICAL_STEP_W-1:0]  gain_step;
    logic [TICAL_STEP_W-1:0]  trim_step;
    logic [SAMPLE_W-1:0]      sat_level;
    logic [TICAL_COUNT_W-1:0] sat_count;
  } tical_cfg_t;

endpackage
