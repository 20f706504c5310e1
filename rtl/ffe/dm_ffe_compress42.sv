// =============================================================================
// dm_ffe_compress42.sv : rows of 4:2 carry-save compressors
// =============================================================================

module dm_ffe_compress42 #(
    parameter int GROUPS = 1,
    parameter int WIDTH  = 32,
    parameter int USED   = WIDTH
) (
    input  logic [GROUPS-1:0][WIDTH-1:0] in0,
    input  logic [GROUPS-1:0][WIDTH-1:0] in1,
    input  logic [GROUPS-1:0][WIDTH-1:0] in2,
    input  logic [GROUPS-1:0][WIDTH-1:0] in3,
    output logic [GROUPS-1:0][WIDTH-1:0] sum,
    output logic [GROUPS-1:0][WIDTH-1:0] carry
);

  // Columns that carry the sum, the rest of a row stays zero
  localparam logic [WIDTH-1:0] ROW_KEEP = WIDTH'((64'd1 << USED) - 1);

  logic [GROUPS-1:0][WIDTH-1:0] lateral;
  logic [GROUPS-1:0][WIDTH-1:0] lateral_in;
  logic [GROUPS-1:0][WIDTH-1:0] parity;
  logic [GROUPS-1:0][WIDTH-1:0] carry_bit;

  // Lateral carry from the first three inputs, so it never ripples
  assign lateral = (in0 & in1) | (in0 & in2) | (in1 & in2);

  // Sum and carry, three XOR levels deep
  assign parity = in0 ^ in1 ^ in2 ^ in3;
  assign carry_bit = (parity & lateral_in) | (~parity & in3);

  // Carries move one column up within their own row. Those out of the top
  // used column are dropped, as the tree works modulo 2**USED.
  for (genvar g = 0; g < GROUPS; g++) begin : g_row
    assign lateral_in[g] = lateral[g] << 1;
    assign sum[g]        = (parity[g] ^ lateral_in[g]) & ROW_KEEP;
    assign carry[g]      = (carry_bit[g] << 1) & ROW_KEEP;
  end

endmodule
