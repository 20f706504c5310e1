// =============================================================================
// dm_ingress_correct.sv : offset and gain correction of one sample
// =============================================================================

module dm_ingress_correct
  import dm_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic [SAMPLE_W-1:0] sample,
    input  logic [OFFSET_W-1:0] offset,
    input  logic [  GAIN_W-1:0] gain,
    input  logic                keep,
    output logic [SAMPLE_W-1:0] corrected
);

  // sample and offset enter together, gain one cycle later, and keep one
  // cycle after that. A cleared keep writes a zero sample.

  localparam int SUM_W = SAMPLE_W + 2;
  localparam int PRODUCT_W = SUM_W + GAIN_W;
  localparam int SHIFT = GAIN_FRAC + 1;
  localparam int ROUNDED_W = PRODUCT_W - SHIFT;

  localparam logic signed [PRODUCT_W-1:0] HALF = PRODUCT_W'(1) <<< (SHIFT - 1);
  localparam logic signed [ROUNDED_W-1:0] SAMPLE_MAX = ROUNDED_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] SAMPLE_MIN = -ROUNDED_W'(1 << (SAMPLE_W - 1));

  // ---------------------------------------------------------------------------
  // Offset, in half-LSB units
  // ---------------------------------------------------------------------------
  logic signed [SUM_W-1:0] sum_q;

  always_ff @(posedge clk) begin
    sum_q <= (SUM_W'(signed'(sample)) <<< 1) + SUM_W'(signed'(offset));
  end

  // ---------------------------------------------------------------------------
  // Gain
  // ---------------------------------------------------------------------------
  logic signed [PRODUCT_W-1:0] product_q;

  always_ff @(posedge clk) begin
    product_q <= PRODUCT_W'(sum_q) * PRODUCT_W'(signed'({1'b0, gain}));
  end

  // ---------------------------------------------------------------------------
  // Round and saturate
  // ---------------------------------------------------------------------------
  logic signed [PRODUCT_W-1:0] rounded_full;
  logic signed [ROUNDED_W-1:0] rounded;
  logic        [ SAMPLE_W-1:0] saturated;

  assign rounded_full = (product_q + HALF) >>> SHIFT;
  assign rounded      = rounded_full[ROUNDED_W-1:0];

  always_comb begin
    if (rounded > SAMPLE_MAX) begin
      saturated = SAMPLE_MAX[SAMPLE_W-1:0];
    end else if (rounded < SAMPLE_MIN) begin
      saturated = SAMPLE_MIN[SAMPLE_W-1:0];
    end else begin
      saturated = rounded[SAMPLE_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !keep) begin
      corrected <= '0;
    end else begin
      corrected <= saturated;
    end
  end

  logic unused_rounded;
  assign unused_rounded = ^rounded_full[PRODUCT_W-1:ROUNDED_W];

endmodule
