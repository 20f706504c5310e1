// =============================================================================
// dm_tical_wrap.sv : flat-port wrapper of TI-ADC calibration
// =============================================================================

module dm_tical_wrap
  import dm_pkg::*;
  import dm_tical_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         samples_valid,
    input  logic       [        LANES-1:0][SAMPLE_W-1:0] samples_sample,
    input  logic                                         los,
    input  tical_cfg_t                                   csr_cfg,
    input  logic       [       SLICES-1:0]               csr_manual,
    input  logic       [       SLICES-1:0][OFFSET_W-1:0] csr_offset,
    input  logic       [       SLICES-1:0][  GAIN_W-1:0] csr_gain,
    input  logic       [       SLICES-1:0][  TRIM_W-1:0] csr_trim,
    output logic       [       SLICES-1:0]               csr_saturated,
    output logic       [TICAL_LEVEL_W-1:0]               csr_level,
    output logic       [      COUNT_W-1:0]               csr_updates,
    output logic                                         cal_enable,
    output logic       [       SLICES-1:0][OFFSET_W-1:0] cal_offset,
    output logic       [       SLICES-1:0][  GAIN_W-1:0] cal_gain,
    output logic       [       SLICES-1:0][  TRIM_W-1:0] cal_trim,
    input  logic       [       SLICES-1:0]               cal_rail
);

  dm_sample_if #(.LANES(LANES)) samples ();
  dm_tical_csr_if csr ();
  dm_cal_if cal ();

  assign samples.valid  = samples_valid;
  assign samples.sample = samples_sample;

  assign csr.cfg        = csr_cfg;
  assign csr.manual     = csr_manual;
  assign csr.offset     = csr_offset;
  assign csr.gain       = csr_gain;
  assign csr.trim       = csr_trim;
  assign cal.rail       = cal_rail;

  dm_tical #(
      .LANES(LANES)
  ) u_unit (
      .clk    (clk),
      .rst_n  (rst_n),
      .samples(samples),
      .los    (los),
      .csr    (csr),
      .cal    (cal)
  );

  assign csr_saturated = csr.saturated;
  assign csr_level     = csr.level;
  assign csr_updates   = csr.updates;

  assign cal_enable    = cal.enable;
  assign cal_offset    = cal.offset;
  assign cal_gain      = cal.gain;
  assign cal_trim      = cal.trim;

endmodule
