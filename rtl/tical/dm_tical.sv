// =============================================================================
// dm_tical.sv : TI-ADC background offset, gain and skew calibration
// =============================================================================

module dm_tical
  import dm_pkg::*;
  import dm_tical_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input logic                 clk,
    input logic                 rst_n,
          dm_sample_if.snk      samples,
    input logic                 los,
          dm_tical_csr_if.tical csr,
          dm_cal_if.cal         cal
);

  // ---------------------------------------------------------------------------
  // Sums per slice
  // ---------------------------------------------------------------------------
  logic                                                 accumulate;
  logic                                                 first;
  logic                                                 rotate;
  logic        [  TICAL_LEVEL_W-1:0]                    level;
  logic signed [    TICAL_ACC_W-1:0]                    head_error;
  logic        [TICAL_MAG_ACC_W-1:0]                    head_magnitude;
  logic signed [    TICAL_ACC_W-1:0]                    head_skew;
  logic        [         SLICES-1:0][TICAL_COUNT_W-1:0] hits;

  dm_tical_measure #(
      .LANES(LANES)
  ) u_measure (
      .clk           (clk),
      .rst_n         (rst_n),
      .samples       (samples),
      .rail          (cal.rail),
      .accumulate    (accumulate),
      .first         (first),
      .rotate        (rotate),
      .decided       (csr.cfg.decided),
      .level         (level),
      .sat_level     (csr.cfg.sat_level),
      .head_error    (head_error),
      .head_magnitude(head_magnitude),
      .head_skew     (head_skew),
      .hits          (hits)
  );

  // ---------------------------------------------------------------------------
  // Updates and correction state
  // ---------------------------------------------------------------------------
  logic signed [SLICES-1:0][TICAL_OFFSET_W-1:0] offset_state;
  logic        [SLICES-1:0][  TICAL_GAIN_W-1:0] gain_state;
  logic signed [SLICES-1:0][  TICAL_TRIM_W-1:0] trim_state;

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

  // ---------------------------------------------------------------------------
  // Rounded corrections
  // ---------------------------------------------------------------------------
  // The state range stops half an LSB short of the port limits, so rounding
  // never carries out of the port width.
  localparam int HALF = 1 << (TICAL_FRAC - 1);

  assign cal.enable = csr.cfg.enable;

  for (genvar s = 0; s < SLICES; s++) begin : g_round
    logic signed [TICAL_OFFSET_W-1:0] offset_rounded;
    logic        [  TICAL_GAIN_W-1:0] gain_rounded;
    logic signed [  TICAL_TRIM_W-1:0] trim_rounded;

    assign offset_rounded = (signed'(offset_state[s]) + TICAL_OFFSET_W'(HALF)) >>> TICAL_FRAC;
    assign gain_rounded   = (gain_state[s] + TICAL_GAIN_W'(HALF)) >> TICAL_FRAC;
    assign trim_rounded   = (signed'(trim_state[s]) + TICAL_TRIM_W'(HALF)) >>> TICAL_FRAC;

    assign cal.offset[s]  = offset_rounded[OFFSET_W-1:0];
    assign cal.gain[s]    = gain_rounded[GAIN_W-1:0];
    assign cal.trim[s]    = trim_rounded[TRIM_W-1:0];

    logic unused_rounded;
    assign unused_rounded = ^{
      offset_rounded[TICAL_OFFSET_W-1:OFFSET_W],
      gain_rounded[TICAL_GAIN_W-1:GAIN_W],
      trim_rounded[TICAL_TRIM_W-1:TRIM_W]
    };
  end

endmodule
