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
    .publish_index (host.publish_index),
    .preset_sel    (host.preset_sel),
    .host_owner_wr (host.owner_wr),
    .owner         (host.owner),
    .pending       (host.pending),
    .last_src      (host.last_src),
    .commit_count  (host.commit_count),
    .commit_done   (host.commit_done),
    .active        (host.active),
    .shadow        (host.shadow),
    .staging       (host.staging),
    .preset        (host.preset),
    .presets       (u_coef.preset_q),
    .adapt_wr      (loops.adapt_wr),
    .adapt_commit  (loops.adapt_commit),
    .adapt_enable  (loops.adapt_enable),
    .seq_preset    (loops.seq_preset),
    .seq_shadow    (loops.seq_shadow),
    .seq_index     (loops.seq_index),
    .seq_hold      (loops.seq_hold),
    .commit_src    (loops.commit_src),
    .adapt_cancel  (loops.adapt_cancel),
    .reload        (loops.reload),
    .pend_host     (u_coef.pend_host_q),
    .pend_adapt    (u_coef.pend_adapt_q)
);
