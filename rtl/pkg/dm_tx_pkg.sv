// =============================================================================
// dm_tx_pkg.sv : transmit lane widths, latencies and types
// =============================================================================

package dm_tx_pkg;

  localparam int SYM_W              = dm_pkg::SYM_W;
  localparam int PRBS_ORDER         = dm_pkg::PRBS_ORDER;
  localparam int DAC_W              = 8;   // signed DAC code
  localparam int TX_TAPS            = 8;
  localparam int TX_CURSOR_W        = $clog2(TX_TAPS);
  localparam int TX_COEF_W          = 9;   // signed, 128 gives +48 codes at level +3
  localparam int TX_LEVEL_W         = 3;   // -3, -1, +1, +3, and 0 for no vector
  localparam int TX_SUM_W           = TX_COEF_W + TX_LEVEL_W + $clog2(TX_TAPS) - 1;
  localparam int TX_Y_W             = 10;  // signed, quarter DAC codes
  localparam int TX_FFE_SHIFT       = 1;   // y = sat(round(sum / 2**TX_FFE_SHIFT))
  localparam int PD_SEGMENTS        = 16;
  localparam int PD_POINTS          = PD_SEGMENTS + 1;
  localparam int PD_INDEX_W         = $clog2(PD_SEGMENTS);
  localparam int PD_CODE_W          = 9;   // signed breakpoint code
  localparam int PD_FRAC_W          = TX_Y_W - PD_INDEX_W;
  localparam int TX_PATTERN_W       = 64;  // 32 symbols, repeats at every width

  // Slot to dac_code, and the slot offset at which each bank is used
  localparam int TX_LATENCY         = 14;
  localparam int TX_FFE_COMMIT_LAG  = 6;
  localparam int TX_PD_COMMIT_LAG   = 10;

  typedef enum logic [1:0] {
    TX_SOURCE_STREAM  = 2'd0,
    TX_SOURCE_PRBS    = 2'd1,
    TX_SOURCE_PATTERN = 2'd2
  } tx_source_e;

  typedef struct packed {
    logic [TX_CURSOR_W-1:0]                cursor;
    logic [TX_TAPS-1:0][TX_COEF_W-1:0]     coef;
  } tx_ffe_set_t;

  typedef logic [PD_POINTS-1:0][PD_CODE_W-1:0] pd_table_t;

endpackage
