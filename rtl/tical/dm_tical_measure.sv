// =============================================================================
// dm_tical_measure.sv : per-slice error, magnitude and skew sums
// =============================================================================

module dm_tical_measure
  import dm_pkg::*;
  import dm_tical_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
           dm_sample_if.snk                                          samples,
    input  logic            [         SLICES-1:0]                    rail,
    input  logic                                                     accumulate,
    input  logic                                                     first,
    input  logic                                                     rotate,
    input  logic                                                     decided,
    input  logic            [  TICAL_LEVEL_W-1:0]                    level,
    input  logic            [       SAMPLE_W-1:0]                    sat_level,
    output logic signed     [    TICAL_ACC_W-1:0]                    head_error,
    output logic            [TICAL_MAG_ACC_W-1:0]                    head_magnitude,
    output logic signed     [    TICAL_ACC_W-1:0]                    head_skew,
    output logic            [         SLICES-1:0][TICAL_COUNT_W-1:0] hits
);

  localparam int WINDOW = (LANES > SLICES) ? SLICES + 1 : SLICES;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [TICAL_ERROR_W-1:0] error_t;

  if (LANES % SLICES != 0) begin : g_lanes_check
    $error("LANES must be a multiple of the slice count");
  end

  // ---------------------------------------------------------------------------
  // Input window
  // ---------------------------------------------------------------------------
  // Positions 0 to 31 of a vector, with the last sample of the vector before
  // it and the sample after position 31. At a width of 32 that sample is
  // position 0 of the next vector, so every width takes the terms one cycle
  // after the vector arrives.
  sample_t [WINDOW-1:0] window_q;
  logic    [SLICES-1:0] rail_q;
  sample_t              earlier_q;
  sample_t              last_q;
  logic                 last_valid_q;
  logic                 window_valid_q;

  always_ff @(posedge clk) begin
    for (int j = 0; j < WINDOW; j++) begin
      window_q[j] <= samples.sample[j];
    end
    rail_q <= rail;
    earlier_q <= last_q;
    last_q <= samples.sample[LANES-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q   <= 1'b0;
      window_valid_q <= 1'b0;
    end else begin
      last_valid_q   <= samples.valid;
      window_valid_q <= samples.valid && last_valid_q;
    end
  end

  logic    term_valid;
  sample_t later_last;

  assign term_valid = window_valid_q && samples.valid;
  assign later_last = (LANES > SLICES) ? window_q[WINDOW-1] : samples.sample[0];

  // ---------------------------------------------------------------------------
  // Decision level
  // ---------------------------------------------------------------------------
  logic [TICAL_LEVEL_W-1:0] level_used;
  logic [  TICAL_LEVEL_W:0] threshold;
  logic [TICAL_LEVEL_W+1:0] level3;

  assign level_used = decided ? level : '0;
  assign threshold  = {level_used, 1'b0};
  assign level3     = (TICAL_LEVEL_W + 2)'(threshold) + (TICAL_LEVEL_W + 2)'(level_used);

  // ---------------------------------------------------------------------------
  // Per-slice terms and sums
  // ---------------------------------------------------------------------------
  logic signed [SLICES-1:0][    TICAL_ACC_W-1:0] error_sum_q;
  logic        [SLICES-1:0][TICAL_MAG_ACC_W-1:0] magnitude_sum_q;
  logic signed [SLICES-1:0][    TICAL_ACC_W-1:0] skew_sum_q;
  logic        [SLICES-1:0][  TICAL_COUNT_W-1:0] hits_q;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    sample_t x;
    sample_t earlier;
    sample_t later;

    assign x       = window_q[s];
    assign earlier = (s == 0) ? earlier_q : window_q[(s+SLICES-1)%SLICES];
    assign later   = (s == SLICES - 1) ? later_last : window_q[(s+1)%SLICES];

    // Decision and error
    // Thresholds at -2L, 0 and 2L, a sample on a threshold takes the upper
    // level, as in the slicer.
    error_t wide_x;
    error_t error;
    logic   upper;

    assign wide_x = error_t'(x);
    assign upper  = x[SAMPLE_W-1] ? (wide_x >= -error_t'(threshold)) : (wide_x >= error_t'(threshold));

    always_comb begin
      case ({
        x[SAMPLE_W-1], upper
      })
        2'b01:   error = wide_x - error_t'(level3);
        2'b00:   error = wide_x - error_t'(level_used);
        2'b11:   error = wide_x + error_t'(level_used);
        default: error = wide_x + error_t'(level3);
      endcase
    end

    // Skew, signed by the neighbours
    error_t                   skew;
    logic   [TICAL_MAG_W-1:0] magnitude;

    always_comb begin
      if (later[SAMPLE_W-1] == earlier[SAMPLE_W-1]) begin
        skew = '0;
      end else if (!later[SAMPLE_W-1]) begin
        skew = error;
      end else begin
        skew = -error;
      end
    end

    assign magnitude = x[SAMPLE_W-1] ? TICAL_MAG_W'(-wide_x) : TICAL_MAG_W'(x);

    // Sums
    // Processing rotates the sums toward slice 0, so the engine reads every
    // slice at one place instead of through a wide multiplexer.
    logic signed [    TICAL_ACC_W-1:0] error_base;
    logic        [TICAL_MAG_ACC_W-1:0] magnitude_base;
    logic signed [    TICAL_ACC_W-1:0] skew_base;
    logic        [  TICAL_COUNT_W-1:0] hits_base;
    logic                              hit;

    assign error_base     = first ? '0 : error_sum_q[s];
    assign magnitude_base = first ? '0 : magnitude_sum_q[s];
    assign skew_base      = first ? '0 : skew_sum_q[s];
    assign hits_base      = first ? '0 : hits_q[s];
    assign hit            = magnitude >= sat_level || rail_q[s];

    always_ff @(posedge clk) begin
      if (accumulate) begin
        if (term_valid) begin
          error_sum_q[s]     <= error_base + TICAL_ACC_W'(error);
          magnitude_sum_q[s] <= magnitude_base + TICAL_MAG_ACC_W'(magnitude);
          skew_sum_q[s]      <= skew_base + TICAL_ACC_W'(skew);
          hits_q[s]          <= hits_base + TICAL_COUNT_W'(hit);
        end else begin
          error_sum_q[s]     <= error_base;
          magnitude_sum_q[s] <= magnitude_base;
          skew_sum_q[s]      <= skew_base;
          hits_q[s]          <= hits_base;
        end
      end else if (rotate) begin
        error_sum_q[s]     <= error_sum_q[(s+1)%SLICES];
        magnitude_sum_q[s] <= magnitude_sum_q[(s+1)%SLICES];
        skew_sum_q[s]      <= skew_sum_q[(s+1)%SLICES];
      end
    end
  end

  assign head_error     = error_sum_q[0];
  assign head_magnitude = magnitude_sum_q[0];
  assign head_skew      = skew_sum_q[0];
  assign hits           = hits_q;

endmodule
