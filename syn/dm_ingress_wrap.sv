// =============================================================================
// dm_ingress_wrap.sv : flat-port wrapper of the ingress
// =============================================================================

module dm_ingress_wrap
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    raw_valid,
    input  logic         [ LANES-1:0][SAMPLE_W-1:0] raw_sample,
    output logic                                    out_valid,
    output logic         [ LANES-1:0][SAMPLE_W-1:0] out_sample,
    input  ingress_cfg_t                            csr_ingress_cfg,
    input  los_cfg_t                                csr_los_cfg,
    output logic                                    csr_los,
    input  logic                                    cal_enable,
    input  logic         [SLICES-1:0][OFFSET_W-1:0] cal_offset,
    input  logic         [SLICES-1:0][  GAIN_W-1:0] cal_gain,
    input  logic         [SLICES-1:0][  TRIM_W-1:0] cal_trim,
    output logic         [SLICES-1:0]               cal_rail
);

  dm_sample_if #(.LANES(LANES)) raw ();
  dm_sample_if #(.LANES(LANES)) out ();
  dm_csr_if csr ();
  dm_cal_if cal ();

  assign raw.valid       = raw_valid;
  assign raw.sample      = raw_sample;

  assign csr.ingress_cfg = csr_ingress_cfg;
  assign csr.los_cfg     = csr_los_cfg;

  assign cal.enable      = cal_enable;
  assign cal.offset      = cal_offset;
  assign cal.gain        = cal_gain;
  assign cal.trim        = cal_trim;

  dm_ingress #(
      .LANES(LANES)
  ) u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .raw  (raw),
      .out  (out),
      .csr  (csr),
      .cal  (cal)
  );

  assign out_valid  = out.valid;
  assign out_sample = out.sample;

  assign csr_los    = csr.los;
  assign cal_rail   = cal.rail;

endmodule
