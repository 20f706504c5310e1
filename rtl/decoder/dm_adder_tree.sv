// =============================================================================
// dm_adder_tree.sv : balanced unsigned adder tree
// =============================================================================

module dm_adder_tree #(
    parameter int INPUTS = 32,
    parameter int IN_W   = 1,
    parameter int OUT_W  = IN_W + $clog2(INPUTS)
) (
    input  logic [INPUTS-1:0][IN_W-1:0] terms,
    output logic [ OUT_W-1:0]           sum
);

  // Halves are summed by recursion so that the depth is log2 of the inputs
  // whatever the synthesis flow does with adder chains.
  if (INPUTS == 1) begin : g_leaf
    assign sum = terms[0];
  end else begin : g_node
    localparam int HIGH = INPUTS / 2;
    localparam int LOW = INPUTS - HIGH;
    localparam int LOW_W = IN_W + $clog2(LOW);
    localparam int HIGH_W = IN_W + $clog2(HIGH);

    logic [ LOW_W-1:0] low_sum;
    logic [HIGH_W-1:0] high_sum;

    dm_adder_tree #(
        .INPUTS(LOW),
        .IN_W  (IN_W)
    ) u_low (
        .terms(terms[LOW-1:0]),
        .sum  (low_sum)
    );

    dm_adder_tree #(
        .INPUTS(HIGH),
        .IN_W  (IN_W)
    ) u_high (
        .terms(terms[INPUTS-1:LOW]),
        .sum  (high_sum)
    );

    assign sum = OUT_W'(low_sum) + OUT_W'(high_sum);
  end

endmodule
