// =============================================================================
// dm_tx_ffe_group.sv : positions sharing one copy of the tap multiples
// =============================================================================

// The group is kept as a module of its own in synthesis. Flattened, its
// copies of the multiples are identical flops that synthesis merges into one,
// which then drives every position of the lane.
(* keep_hierarchy *)
module dm_tx_ffe_group
  import dm_tx_pkg::*;
#(
    parameter int POSITIONS = 32,
    parameter int MULT_W    = TX_COEF_W + TX_LEVEL_W - 1,
    parameter int ENTRIES   = POSITIONS + TX_TAPS - 1
) (
    input  logic                                  clk,
    input  logic [  ENTRIES-1:0]                  nonzero,
    input  logic [  ENTRIES-1:0]                  negative,
    input  logic [  ENTRIES-1:0]                  triple,
    input  logic [  TX_TAPS-1:0][3:0][MULT_W-1:0] multiple,
    output logic [POSITIONS-1:0][TX_Y_W-1:0]      y
);

  logic [TX_TAPS-1:0][3:0][MULT_W-1:0] multiple_q;

  // ---------------------------------------------------------------------------
  // Multiples copy
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    multiple_q <= multiple;
  end

  // ---------------------------------------------------------------------------
  // Positions
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < POSITIONS; p++) begin : g_position
    dm_tx_ffe_position #(
        .MULT_W(MULT_W)
    ) u_position (
        .clk     (clk),
        .nonzero (nonzero[p+:TX_TAPS]),
        .negative(negative[p+:TX_TAPS]),
        .triple  (triple[p+:TX_TAPS]),
        .multiple(multiple_q),
        .y       (y[p])
    );
  end

endmodule
