// =============================================================================
// dm_ffe_checker_bind.sv : binds the FFE checker into every dm_ffe
// =============================================================================

bind dm_ffe dm_ffe_checker #(
    .LANES    (LANES),
    .SET_DELAY(SET_DELAY),
    .MULT_W   (MULT_W)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .presetn       (presetn),
    .in_valid      (samples.valid),
    .out_valid     (ffe_out.valid),
    .out_y         (ffe_out.y),
    .active_set    (active_set),
    .set_travel    (set_q),
    .multiple      (multiple),
    .host_wr_shadow(host.wr_shadow),
    .host_commit   (host.commit),
    .host_publish  (host.publish),
    .host_owner_wr (host.owner_wr),
    .owner         (host.owner),
    .pending       (host.pending),
    .last_src      (host.last_src),
    .commit_count  (host.commit_count),
    .commit_done   (host.commit_done),
    .active        (host.active),
    .shadow        (host.shadow),
    .preset        (host.preset),
    .adapt_wr      (loops.adapt_wr),
    .adapt_commit  (loops.adapt_commit),
    .adapt_enable  (loops.adapt_enable),
    .seq_preset    (loops.seq_preset),
    .seq_shadow    (loops.seq_shadow),
    .commit_src    (loops.commit_src),
    .adapt_cancel  (loops.adapt_cancel),
    .reload        (loops.reload),
    .pend_adapt    (u_coef.pend_adapt_q)
);
