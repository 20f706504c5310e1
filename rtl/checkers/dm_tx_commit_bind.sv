// =============================================================================
// dm_tx_commit_bind.sv : binds the commit checker into both active banks
// =============================================================================

bind dm_tx_regs_bank dm_tx_commit_checker #(
    .WIDTH(WIDTH),
    .LAG  (LAG)
) u_commit_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .presetn(presetn),
    .commit (commit),
    .pending(pending),
    .done   (done),
    .shadow (shadow),
    .active (active)
);
