// =============================================================================
// dm_cdr_tree.sv : pipelined carry-save tree of 3:2 compressors
// =============================================================================

module dm_cdr_tree #(
    parameter int ROWS   = 1350,
    parameter int WIDTH  = 31,
    parameter int STAGES = 3
) (
    input  logic                       clk,
    input  logic [ROWS-1:0][WIDTH-1:0] rows,
    output logic [     1:0][WIDTH-1:0] sum
);

  // ---------------------------------------------------------------------------
  // Level plan
  // ---------------------------------------------------------------------------
  function automatic int rows_after(input int levels);
    int count;
    count = ROWS;
    for (int l = 0; l < levels; l++) begin
      if (count > 2) begin
        count = 2 * (count / 3) + count % 3;
      end
    end
    return count;
  endfunction

  function automatic int depth_of();
    int levels;
    levels = 0;
    while (rows_after(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int DEPTH = depth_of();
  localparam int PER_STAGE = (DEPTH + STAGES - 1) / STAGES;

  // The first stage also forms the partial products, so it takes the
  // levels left over by the others.
  localparam int FIRST = DEPTH - (STAGES - 1) * PER_STAGE;

  if (ROWS < 3) begin : g_rows_check
    $error("dm_cdr_tree needs at least three rows");
  end

  if (FIRST < 1) begin : g_stages_check
    $error("dm_cdr_tree has more stages than compressor levels");
  end

  // ---------------------------------------------------------------------------
  // Compressor levels
  // ---------------------------------------------------------------------------
  // Every row is a non-negative number and the sum of all rows fits in WIDTH
  // bits, so the carries out of the top column are always 0.
  for (genvar l = 0; l < DEPTH; l++) begin : g_level
    localparam int IN = rows_after(l);
    localparam int GROUPS = IN / 3;
    localparam int REST = IN % 3;
    localparam int OUT = rows_after(l + 1);
    localparam bit CUT = l + 1 >= FIRST && (l + 1 - FIRST) % PER_STAGE == 0;

    logic [ IN-1:0][WIDTH-1:0] level_in;
    logic [OUT-1:0][WIDTH-1:0] level_out;
    logic [OUT-1:0][WIDTH-1:0] staged;

    if (l == 0) begin : g_first
      assign level_in = rows;
    end else begin : g_next
      assign level_in = g_level[l-1].staged;
    end

    // Sums first, then carries, so rows of one weight stay together
    for (genvar g = 0; g < GROUPS; g++) begin : g_csa
      logic [WIDTH-1:0] a;
      logic [WIDTH-1:0] b;
      logic [WIDTH-1:0] c;

      assign a                   = level_in[3*g];
      assign b                   = level_in[3*g+1];
      assign c                   = level_in[3*g+2];
      assign level_out[g]        = a ^ b ^ c;
      assign level_out[GROUPS+g] = ((a & b) | (a & c) | (b & c)) << 1;
    end

    for (genvar r = 0; r < REST; r++) begin : g_pass
      assign level_out[2*GROUPS+r] = level_in[3*GROUPS+r];
    end

    if (CUT) begin : g_register
      always_ff @(posedge clk) begin
        staged <= level_out;
      end
    end else begin : g_wire
      assign staged = level_out;
    end
  end

  assign sum = g_level[DEPTH-1].staged;

endmodule
