// =============================================================================
// dm_cdr_tree.sv : pipelined signed adder tree, two levels per stage
// =============================================================================

module dm_cdr_tree #(
    parameter int TERMS  = 225,
    parameter int IN_W   = 13,
    parameter int STAGES = 4,
    parameter int OUT_W  = IN_W + 2 * STAGES
) (
    input  logic                       clk,
    input  logic [TERMS-1:0][IN_W-1:0] terms,
    output logic [OUT_W-1:0]           sum
);

  if (STAGES < 1) begin : g_stages_check
    $error("dm_cdr_tree needs at least one stage");
  end

  localparam int PAIRS = (TERMS + 1) / 2;
  localparam int QUADS = (PAIRS + 1) / 2;
  localparam int PAIR_W = IN_W + 1;
  localparam int QUAD_W = IN_W + 2;

  logic [PAIRS-1:0][PAIR_W-1:0] pair;
  logic [QUADS-1:0][QUAD_W-1:0] quad;
  logic [QUADS-1:0][QUAD_W-1:0] quad_q;

  // First level
  for (genvar i = 0; i < PAIRS; i++) begin : g_pair
    if (2 * i + 1 < TERMS) begin : g_add
      assign pair[i] = PAIR_W'(signed'(terms[2*i])) + PAIR_W'(signed'(terms[2*i+1]));
    end else begin : g_pass
      assign pair[i] = PAIR_W'(signed'(terms[2*i]));
    end
  end

  // Second level
  for (genvar i = 0; i < QUADS; i++) begin : g_quad
    if (2 * i + 1 < PAIRS) begin : g_add
      assign quad[i] = QUAD_W'(signed'(pair[2*i])) + QUAD_W'(signed'(pair[2*i+1]));
    end else begin : g_pass
      assign quad[i] = QUAD_W'(signed'(pair[2*i]));
    end
  end

  always_ff @(posedge clk) begin
    quad_q <= quad;
  end

  if (STAGES == 1) begin : g_last
    if (QUADS != 1) begin : g_depth_check
      $error("dm_cdr_tree has too few stages for its terms");
    end

    assign sum = quad_q[0];
  end else begin : g_next
    dm_cdr_tree #(
        .TERMS (QUADS),
        .IN_W  (QUAD_W),
        .STAGES(STAGES - 1),
        .OUT_W (OUT_W)
    ) u_next (
        .clk  (clk),
        .terms(quad_q),
        .sum  (sum)
    );
  end

endmodule
