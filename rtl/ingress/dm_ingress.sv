// =============================================================================
// dm_ingress.sv : sample alignment, correction and loss-of-signal
// =============================================================================

module dm_ingress
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input logic             clk,
    input logic             rst_n,
          dm_sample_if.snk  raw,
          dm_sample_if.src  out,
          dm_csr_if.ingress csr,
          dm_cal_if.ingress cal
);

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  // Four registers: input, offset sum, gain product, saturated output. The
  // offset and alignment settings are read one cycle after a vector is
  // presented and the gain two cycles after, so each copy is delayed to meet
  // the first vector it applies to.
  localparam int STAGES = INGRESS_LATENCY;
  localparam int OFFSET_READ = 1;
  localparam int GAIN_READ = 2;
  localparam int OFFSET_DELAY = OFFSET_READ + APPLY_DELAY - 1;
  localparam int GAIN_DELAY = GAIN_READ + APPLY_DELAY - 1;

  if (LANES % SLICES != 0) begin : g_lanes_check
    $error("LANES must be a multiple of the slice count");
  end
  if (STAGES != 4) begin : g_latency_check
    $error("the ingress pipeline is built for a latency of four cycles");
  end

  // ---------------------------------------------------------------------------
  // Setting source and delay
  // ---------------------------------------------------------------------------
  // The copies are pure delays of the active settings and keep shifting
  // through rst_n, so they hold valid settings when the first vector arrives.
  logic [SLICES-1:0][OFFSET_W-1:0] offset_source;
  logic [SLICES-1:0][  GAIN_W-1:0] gain_source;

  assign offset_source = cal.enable ? cal.offset : csr.ingress_cfg.offset;
  assign gain_source   = cal.enable ? cal.gain : csr.ingress_cfg.gain;

  logic [OFFSET_DELAY-1:0][SLICES-1:0]               align_delay;
  logic [OFFSET_DELAY-1:0][SLICES-1:0][OFFSET_W-1:0] offset_delay;
  logic [  GAIN_DELAY-1:0][SLICES-1:0][  GAIN_W-1:0] gain_delay;

  always_ff @(posedge clk) begin
    align_delay[0]  <= csr.ingress_cfg.align;
    offset_delay[0] <= offset_source;
    gain_delay[0]   <= gain_source;
    for (int i = 1; i < OFFSET_DELAY; i++) begin
      align_delay[i]  <= align_delay[i-1];
      offset_delay[i] <= offset_delay[i-1];
    end
    for (int i = 1; i < GAIN_DELAY; i++) begin
      gain_delay[i] <= gain_delay[i-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Input register and valid
  // ---------------------------------------------------------------------------
  // A vector not accepted enters as zeros, so alignment that reaches back to
  // it reads 0.
  logic [ LANES-1:0][SAMPLE_W-1:0] sample_q;
  logic [ LANES-1:0][SAMPLE_W-1:0] previous_q;
  logic [STAGES-1:0]               valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_q <= '0;
    end else if (raw.valid) begin
      sample_q <= raw.sample;
    end else begin
      sample_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    previous_q <= sample_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], raw.valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Alignment and per-position correction
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][SAMPLE_W-1:0] aligned;

  for (genvar p = 0; p < LANES; p++) begin : g_position
    localparam int SLICE = p % SLICES;

    assign aligned[p] = align_delay[OFFSET_DELAY-1][SLICE] ? previous_q[p] : sample_q[p];

    dm_ingress_correct u_correct (
        .clk      (clk),
        .rst_n    (rst_n),
        .sample   (aligned[p]),
        .offset   (offset_delay[OFFSET_DELAY-1][SLICE]),
        .gain     (gain_delay[GAIN_DELAY-1][SLICE]),
        .keep     (valid_q[STAGES-2]),
        .corrected(out.sample[p])
    );
  end

  assign out.valid = valid_q[STAGES-1];

  // ---------------------------------------------------------------------------
  // Rail codes toward the calibration
  // ---------------------------------------------------------------------------
  // The flags follow positions 0 to 31 through the correction stages, so they
  // leave with the corrected samples and are cleared with them.
  localparam logic [SAMPLE_W-1:0] CODE_HIGH = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic [SAMPLE_W-1:0] CODE_LOW = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  logic [SLICES-1:0] rail_sum_q;
  logic [SLICES-1:0] rail_product_q;
  logic [SLICES-1:0] rail_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLICES; s++) begin
      rail_sum_q[s] <= aligned[s] == CODE_HIGH || aligned[s] == CODE_LOW;
    end
    rail_product_q <= rail_sum_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !valid_q[STAGES-2]) begin
      rail_q <= '0;
    end else begin
      rail_q <= rail_product_q;
    end
  end

  assign cal.rail = rail_q;

  // ---------------------------------------------------------------------------
  // Loss of signal
  // ---------------------------------------------------------------------------
  dm_ingress_los u_los (
      .clk   (clk),
      .rst_n (rst_n),
      .valid (out.valid),
      .sample(out.sample[SLICES-1:0]),
      .cfg   (csr.los_cfg),
      .los   (csr.los)
  );

  logic unused_trim;
  assign unused_trim = ^cal.trim;

endmodule
