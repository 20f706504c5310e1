// =============================================================================
// dm_tx_commit_checker.sv : atomic bank commit assertions
// =============================================================================

module dm_tx_commit_checker #(
    parameter int WIDTH = 1,
    parameter int LAG   = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             presetn,
    input logic             commit,
    input logic             pending,
    input logic             done,
    input logic [WIDTH-1:0] shadow,
    input logic [WIDTH-1:0] active
);

  // Checks start after the first cycle with presetn low, because the state
  // before it is the random initial state. The flag itself starts at 0.
  logic checking;

  initial begin
    checking = 1'b0;
  end

  always @(posedge clk) begin
    if (!presetn) begin
      checking <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  a_commit_not_pending :
  assert property (disable iff (!checking) commit |-> !pending && rst_n && presetn)
  else $error("commit started while pending or in reset");

  a_commit_pends :
  assert property (disable iff (!checking) commit |=> pending || !presetn);

  a_pending_from_commit :
  assert property (disable iff (!checking) $rose(pending) |-> $past(commit));

  // ---------------------------------------------------------------------------
  // Copy cycle
  // ---------------------------------------------------------------------------
  // The copy ends the window LAG cycles after the commit, or ends it early at
  // the first cycle with rst_n low.
  a_copy_on_time :
  assert property (disable iff (!checking)
      commit ##1 (rst_n && presetn) [* (LAG - 1)] |=> done || !presetn)
  else $error("commit not copied at the end of its window");

  a_copy_not_early :
  assert property (disable iff (!checking) done && rst_n |-> $past(commit, LAG))
  else $error("commit copied before the end of its window");

  a_copy_while_pending :
  assert property (disable iff (!checking) done |-> pending);

  a_pending_ends_at_copy :
  assert property (disable iff (!checking) pending && !done |=> pending || !presetn);

  // ---------------------------------------------------------------------------
  // Active bank
  // ---------------------------------------------------------------------------
  a_active_changes_at_copy :
  assert property (disable iff (!checking) !$stable(active) |-> $past(done || !presetn))
  else $error("active bank changed outside a copy cycle");

  a_active_takes_shadow :
  assert property (disable iff (!checking) done && presetn |=> active == $past(shadow));

  a_shadow_held :
  assert property (disable iff (!checking) pending && presetn |=> $stable(shadow))
  else $error("shadow changed while its commit was pending");

  a_active_known :
  assert property (disable iff (!checking) !$isunknown({pending, done, active}));

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_tx_commit :
  cover property (disable iff (!checking) commit);

  c_tx_commit_at_reset :
  cover property (disable iff (!checking) pending && !rst_n);

endmodule
