// =============================================================================
// dm_ffe_slice_wrap.sv : register wrapper timing one FFE position
// =============================================================================

module dm_ffe_slice_wrap
  import dm_pkg::*;
#(
    parameter int DIGITS = SAMPLE_W / 2,
    parameter int MULT_W = COEF_W + 2
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    valid,
    input  logic [TAPS-1:0][DIGITS-1:0]             nonzero,
    input  logic [TAPS-1:0][DIGITS-1:0][       1:0] select,
    input  logic [TAPS-1:0][       3:0][MULT_W-1:0] multiple,
    output logic [ Y_W-1:0]                         y
);

  logic                                    valid_q;
  logic [TAPS-1:0][DIGITS-1:0]             nonzero_q;
  logic [TAPS-1:0][DIGITS-1:0][       1:0] select_q;
  logic [TAPS-1:0][       3:0][MULT_W-1:0] multiple_q;

  // Launch registers
  always_ff @(posedge clk) begin
    valid_q    <= valid;
    nonzero_q  <= nonzero;
    select_q   <= select;
    multiple_q <= multiple;
  end

  dm_ffe_slice #(
      .DIGITS(DIGITS),
      .MULT_W(MULT_W)
  ) u_slice (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid   (valid_q),
      .nonzero (nonzero_q),
      .select  (select_q),
      .multiple(multiple_q),
      .y       (y)
  );

endmodule
