// =============================================================================
// eq_tical_engine_top.sv : flat-port harness of the calibration engine for eqy
// =============================================================================

module eq_tical_engine_top
  import dm_pkg::*;
  import dm_tical_pkg::*;
(
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           los,
    input  tical_cfg_t                                                     csr_cfg,
    input  logic                 [         SLICES-1:0]                     csr_manual,
    input  logic                 [         SLICES-1:0][      OFFSET_W-1:0] csr_offset,
    input  logic                 [         SLICES-1:0][        GAIN_W-1:0] csr_gain,
    input  logic                 [         SLICES-1:0][        TRIM_W-1:0] csr_trim,
    output logic                 [         SLICES-1:0]                     csr_saturated,
    output logic                 [  TICAL_LEVEL_W-1:0]                     csr_level,
    output logic                 [        COUNT_W-1:0]                     csr_updates,
    output logic                                                           accumulate,
    output logic                                                           first,
    output logic                                                           rotate,
    output logic                 [  TICAL_LEVEL_W-1:0]                     level,
    input  logic signed          [    TICAL_ACC_W-1:0]                     head_error,
    input  logic                 [TICAL_MAG_ACC_W-1:0]                     head_magnitude,
    input  logic signed          [    TICAL_ACC_W-1:0]                     head_skew,
    input  logic                 [         SLICES-1:0][ TICAL_COUNT_W-1:0] hits,
    output logic signed          [         SLICES-1:0][TICAL_OFFSET_W-1:0] offset_state,
    output logic                 [         SLICES-1:0][  TICAL_GAIN_W-1:0] gain_state,
    output logic signed          [         SLICES-1:0][  TICAL_TRIM_W-1:0] trim_state
);

  dm_tical_csr_if csr ();

  assign csr.cfg    = csr_cfg;
  assign csr.manual = csr_manual;
  assign csr.offset = csr_offset;
  assign csr.gain   = csr_gain;
  assign csr.trim   = csr_trim;

  dm_tical_engine u_engine (
      .clk           (clk),
      .rst_n         (rst_n),
      .los           (los),
      .csr           (csr),
      .accumulate    (accumulate),
      .first         (first),
      .rotate        (rotate),
      .level         (level),
      .head_error    (head_error),
      .head_magnitude(head_magnitude),
      .head_skew     (head_skew),
      .hits          (hits),
      .offset_state  (offset_state),
      .gain_state    (gain_state),
      .trim_state    (trim_state)
  );

  assign csr_saturated = csr.saturated;
  assign csr_level     = csr.level;
  assign csr_updates   = csr.updates;

endmodule
