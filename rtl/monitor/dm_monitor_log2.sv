// =============================================================================
// dm_monitor_log2.sv : piecewise-linear base-2 logarithm, four stages
// =============================================================================

module dm_monitor_log2
  import dm_monitor_pkg::*;
#(
    parameter int IN_W = SNR_SUM_W
) (
    input  logic              clk,
    input  logic [  IN_W-1:0] value,
    output logic [LOG2_W-1:0] result,
    output logic              zero
);

  // ---------------------------------------------------------------------------
  // Widths and tables
  // ---------------------------------------------------------------------------
  localparam int SEGMENTS = 1 << LOG2_SEG_W;
  localparam int MANTISSA_W = LOG2_SEG_W + LOG2_INTERP_W;
  localparam int STEP_W = LOG2_SLOPE_W + LOG2_INTERP_W;
  localparam int LEAD_W = LOG2_INT_W;

  // round(2**16 log2(1 + k/16)) and the rise to the next point
  localparam logic [SEGMENTS-1:0][LOG2_FRAC-1:0] BASE = {
    16'd62534,
    16'd59434,
    16'd56229,
    16'd52911,
    16'd49472,
    16'd45904,
    16'd42196,
    16'd38336,
    16'd34312,
    16'd30109,
    16'd25711,
    16'd21098,
    16'd16248,
    16'd11136,
    16'd5732,
    16'd0
  };
  localparam logic [SEGMENTS-1:0][LOG2_SLOPE_W-1:0] SLOPE = {
    13'd3002,
    13'd3100,
    13'd3205,
    13'd3318,
    13'd3439,
    13'd3568,
    13'd3708,
    13'd3860,
    13'd4024,
    13'd4203,
    13'd4398,
    13'd4613,
    13'd4850,
    13'd5112,
    13'd5404,
    13'd5732
  };

  if (IN_W > (1 << LEAD_W)) begin : g_width_check
    $error("dm_monitor_log2 input wider than its integer part");
  end

  // ---------------------------------------------------------------------------
  // Stage 1: leading one
  // ---------------------------------------------------------------------------
  logic [  IN_W-1:0] value_1;
  logic [LEAD_W-1:0] lead;
  logic [LEAD_W-1:0] lead_1;
  logic              zero_1;

  always_comb begin
    lead = '0;
    for (int i = 0; i < IN_W; i++) begin
      if (value[i]) begin
        lead = LEAD_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    value_1 <= value;
    lead_1  <= lead;
    zero_1  <= value == '0;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: normalize
  // ---------------------------------------------------------------------------
  logic [      IN_W-1:0] normal;
  logic [MANTISSA_W-1:0] mantissa_2;
  logic [    LEAD_W-1:0] lead_2;
  logic                  zero_2;

  assign normal = value_1 << (LEAD_W'(IN_W - 1) - lead_1);

  // The leading one and the bits below the interpolation are dropped
  logic unused_normal;
  assign unused_normal = ^{normal[IN_W-1], normal[IN_W-2-MANTISSA_W:0]};

  always_ff @(posedge clk) begin
    mantissa_2 <= normal[IN_W-2-:MANTISSA_W];
    lead_2     <= lead_1;
    zero_2     <= zero_1;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: segment base and interpolation
  // ---------------------------------------------------------------------------
  logic [   LOG2_SEG_W-1:0] segment;
  logic [LOG2_INTERP_W-1:0] interp;
  logic [    LOG2_FRAC-1:0] base_3;
  logic [       STEP_W-1:0] step_3;
  logic [       LEAD_W-1:0] lead_3;
  logic                     zero_3;

  assign segment = mantissa_2[MANTISSA_W-1-:LOG2_SEG_W];
  assign interp  = mantissa_2[LOG2_INTERP_W-1:0];

  always_ff @(posedge clk) begin
    base_3 <= BASE[segment];
    step_3 <= STEP_W'(SLOPE[segment]) * STEP_W'(interp);
    lead_3 <= lead_2;
    zero_3 <= zero_2;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: sum
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    result <= {lead_3, base_3} + LOG2_W'(step_3 >> LOG2_INTERP_W);
    zero   <= zero_3;
  end

endmodule
