// =============================================================================
// dm_adapt_taps_stub.sv : empty tap accumulators for the shared-logic run
// =============================================================================

// The kept hierarchy holds the inputs as loads, so the window registers and
// the error logic that feed the accumulators stay in the netlist.
(* keep_hierarchy *)
module dm_adapt_taps
  import dm_pkg::*;
#(
    parameter int STATES = MLSE_STATES
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     reload,
    input  coef_set_t                                active,
    input  logic                                     update,
    input  logic                                     error_pos,
    input  logic                                     error_neg,
    input  logic      [ADAPT_MU_W-1:0]               mu,
    input  logic                                     pull_up,
    input  logic                                     pull_down,
    input  logic      [ADAPT_MU_W-1:0]               pull_shift,
    input  logic                                     beta_pull_up,
    input  logic                                     beta_pull_down,
    input  logic      [ADAPT_MU_W-1:0]               beta_pull_shift,
    input  logic      [      TAPS-1:0][SAMPLE_W-1:0] window,
    input  logic      [  CURSOR_W-1:0]               index,
    output logic      [  CURSOR_W-1:0]               cursor,
    output logic      [    COEF_W-1:0]               word
);

  assign cursor = '0;
  assign word   = '0;

endmodule
