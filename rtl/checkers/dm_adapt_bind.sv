// =============================================================================
// dm_adapt_bind.sv : binds the adaptation checker
// =============================================================================

bind dm_adapt dm_adapt_checker #(
    .LANES (LANES),
    .STATES(STATES)
) u_adapt_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .owner       (coef.owner),
    .adapt_allow (seq.adapt_allow),
    .freeze      (cfg.freeze),
    .reload      (coef.reload),
    .active      (coef.active),
    .adapt_wr    (coef.adapt_wr),
    .adapt_index (coef.adapt_index),
    .adapt_data  (coef.adapt_data),
    .adapt_commit(coef.adapt_commit),
    .acq_start   (seq.scale_load),
    .mlse_mode   (seq.mlse_mode),
    .mu_target   (mu_target),
    .ramp        (u_target.ramp_q),
    .init_scale  (seq.scale_init),
    .init_alpha  (cfg.init_alpha),
    .init_beta   (cfg.init_beta),
    .scale_acc   (u_target.scale_acc_q),
    .alpha_acc   (u_target.alpha_acc_q),
    .product     (u_target.product_q),
    .beta_ramp   (u_target.beta_ramp),
    .beta_acc    (u_target.beta_acc),
    .beta_product(beta_product),
    .beta        (beta),
    .scale       (scale),
    .alpha       (alpha),
    .cursor      (cursor),
    .late_select (late_select_q),
    .updates     (updates_q)
);
