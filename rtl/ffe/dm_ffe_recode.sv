// =============================================================================
// dm_ffe_recode.sv : radix-4 Booth digits of one sample
// =============================================================================

module dm_ffe_recode
  import dm_pkg::*;
#(
    parameter int DIGITS = SAMPLE_W / 2
) (
    input  logic [SAMPLE_W-1:0]      sample,
    output logic [  DIGITS-1:0]      nonzero,
    output logic [  DIGITS-1:0][1:0] select    // {negative, double}
);

  logic [SAMPLE_W:0] extended;

  assign extended = {sample, 1'b0};

  // Digit i is -2*b[2i+1] + b[2i] + b[2i-1], with b[-1] = 0
  for (genvar i = 0; i < DIGITS; i++) begin : g_digit
    logic [2:0] triplet;

    assign triplet      = extended[2*i+:3];
    assign nonzero[i]   = (triplet != 3'b000) && (triplet != 3'b111);
    assign select[i][1] = triplet[2];
    assign select[i][0] = (triplet == 3'b011) || (triplet == 3'b100);
  end

endmodule
