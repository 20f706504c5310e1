// =============================================================================
// dm_adapt_taps_wrap.sv : flat-port wrapper of the tap accumulators
// =============================================================================

module dm_adapt_taps_wrap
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

  dm_adapt_taps #(
      .STATES(STATES)
  ) u_taps (
      .clk            (clk),
      .rst_n          (rst_n),
      .reload         (reload),
      .active         (active),
      .update         (update),
      .error_pos      (error_pos),
      .error_neg      (error_neg),
      .mu             (mu),
      .pull_up        (pull_up),
      .pull_down      (pull_down),
      .pull_shift     (pull_shift),
      .beta_pull_up   (beta_pull_up),
      .beta_pull_down (beta_pull_down),
      .beta_pull_shift(beta_pull_shift),
      .window         (window),
      .index          (index),
      .cursor         (cursor),
      .word           (word)
  );

endmodule
