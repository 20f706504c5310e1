// =============================================================================
// dm_ffe_round.sv : final add, scaling and saturation
// =============================================================================

module dm_ffe_round
  import dm_pkg::*;
#(
    parameter int WIDTH = FFE_SUM_W
) (
    input  logic [WIDTH-1:0] sum,
    input  logic [WIDTH-1:0] carry,
    output logic [  Y_W-1:0] y
);

  localparam int SCALED_W = FFE_SUM_W - FFE_SHIFT;
  localparam int EXCESS_W = SCALED_W - Y_W + 1;

  logic [SCALED_W-1:0] scaled;
  logic [EXCESS_W-1:0] excess;
  logic                overflow;

  // The rounding half is already part of the tree bias. Bits of the total
  // above FFE_SUM_W are never used, so a wider row gives the same result.
  assign scaled   = SCALED_W'((sum + carry) >> FFE_SHIFT);

  // Saturate unless every bit above the result repeats its sign
  assign excess   = scaled[SCALED_W-1-:EXCESS_W];
  assign overflow = (excess != '0) && (excess != '1);

  always_comb begin
    if (!overflow) begin
      y = scaled[Y_W-1:0];
    end else if (scaled[SCALED_W-1]) begin
      y = {1'b1, {(Y_W - 1) {1'b0}}};
    end else begin
      y = {1'b0, {(Y_W - 1) {1'b1}}};
    end
  end

endmodule
