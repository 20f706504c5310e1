// =============================================================================
// dm_ffe_slice_stub.sv : empty FFE position for the formal harnesses
// =============================================================================

module dm_ffe_slice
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

  assign y = '0;

endmodule
