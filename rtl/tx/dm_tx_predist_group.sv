// =============================================================================
// dm_tx_predist_group.sv : positions sharing one copy of the table
// =============================================================================

// The group is kept as a module of its own in synthesis. Flattened, its
// copies of the table are identical flops that synthesis merges into one,
// which then drives every position of the lane.
(* keep_hierarchy *)
module dm_tx_predist_group
  import dm_tx_pkg::*;
#(
    parameter int POSITIONS = 32,
    parameter int STEP_W    = PD_CODE_W + 1
) (
    input  logic                                   clk,
    input  logic [  POSITIONS-1:0][TX_Y_W-1:0]     y,
    input  logic [PD_SEGMENTS-1:0][PD_CODE_W-1:0]  base,
    input  logic [PD_SEGMENTS-1:0][   STEP_W-1:0]  step,
    output logic [  POSITIONS-1:0][ DAC_W-1:0]     code
);

  logic [PD_SEGMENTS-1:0][PD_CODE_W-1:0]  base_q;
  logic [PD_SEGMENTS-1:0][   STEP_W-1:0]  step_q;

  // ---------------------------------------------------------------------------
  // Table copy
  // ---------------------------------------------------------------------------
  // The copy is taken in the cycle y arrives, so the lookup is made one cycle
  // later, together with the multiply.
  always_ff @(posedge clk) begin
    base_q <= base;
    step_q <= step;
  end

  // ---------------------------------------------------------------------------
  // Positions
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < POSITIONS; p++) begin : g_position
    dm_tx_predist_position #(
        .STEP_W(STEP_W)
    ) u_position (
        .clk (clk),
        .y   (y[p]),
        .base(base_q),
        .step(step_q),
        .code(code[p])
    );
  end

endmodule
