// =============================================================================
// dm_ffe_multiples.sv : signed multiples of every coefficient
// =============================================================================

module dm_ffe_multiples
  import dm_pkg::*;
#(
    parameter int MULT_W = COEF_W + 2
) (
    input  logic                                    clk,
    input  logic [TAPS-1:0][COEF_W-1:0]             coef,
    output logic [TAPS-1:0][       3:0][MULT_W-1:0] multiple  // {-2c, -c, +2c, +c}
);

  // Entry index is the Booth select {negative, double}
  localparam int SEL_P1 = 0;
  localparam int SEL_P2 = 1;
  localparam int SEL_M1 = 2;
  localparam int SEL_M2 = 3;

  logic [TAPS-1:0][3:0][MULT_W-1:0] multiple_next;

  for (genvar k = 0; k < TAPS; k++) begin : g_tap
    logic signed [MULT_W-1:0] single;

    assign single                   = MULT_W'(signed'(coef[k]));
    assign multiple_next[k][SEL_P1] = single;
    assign multiple_next[k][SEL_P2] = single <<< 1;
    assign multiple_next[k][SEL_M1] = -single;
    assign multiple_next[k][SEL_M2] = -(single <<< 1);
  end

  always_ff @(posedge clk) begin
    multiple <= multiple_next;
  end

endmodule
