// =============================================================================
// dm_tical_measure_wrap.sv : flat-port wrapper of the calibration sums
// =============================================================================

module dm_tical_measure_wrap
  import dm_pkg::*;
  import dm_tical_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 samples_valid,
    input  logic        [          LANES-1:0][     SAMPLE_W-1:0] samples_sample,
    input  logic        [         SLICES-1:0]                    rail,
    input  logic                                                 accumulate,
    input  logic                                                 first,
    input  logic                                                 rotate,
    input  logic                                                 decided,
    input  logic        [  TICAL_LEVEL_W-1:0]                    level,
    input  logic        [       SAMPLE_W-1:0]                    sat_level,
    output logic signed [    TICAL_ACC_W-1:0]                    head_error,
    output logic        [TICAL_MAG_ACC_W-1:0]                    head_magnitude,
    output logic signed [    TICAL_ACC_W-1:0]                    head_skew,
    output logic        [         SLICES-1:0][TICAL_COUNT_W-1:0] hits
);

  dm_sample_if #(.LANES(LANES)) samples ();

  assign samples.valid  = samples_valid;
  assign samples.sample = samples_sample;

  dm_tical_measure #(
      .LANES(LANES)
  ) u_measure (
      .clk           (clk),
      .rst_n         (rst_n),
      .samples       (samples),
      .rail          (rail),
      .accumulate    (accumulate),
      .first         (first),
      .rotate        (rotate),
      .decided       (decided),
      .level         (level),
      .sat_level     (sat_level),
      .head_error    (head_error),
      .head_magnitude(head_magnitude),
      .head_skew     (head_skew),
      .hits          (hits)
  );

endmodule
