// =============================================================================
// dm_level_bind.sv : binds the level estimator checker
// =============================================================================

bind dm_level_est dm_level_checker #(
    .LANES (LANES),
    .STATES(STATES)
) u_level_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .presetn   (presetn),
    .late_valid(late_tap.valid),
    .late_y    (late_tap.y),
    .late_sym  (late_tap.sym),
    .wr        (host.wr),
    .wr_index  (host.wr_index),
    .wr_data   (host.wr_data),
    .wr_bytes  (host.wr_bytes),
    .init      (host.init | host.seq_init),
    .freeze    (host.freeze && !follow),
    .step      (host.step),
    .init_scale(host.seq_init ? host.seq_scale : host.init_scale),
    .init_alpha(host.seq_init ? host.seq_alpha : host.init_alpha),
    .init_beta (host.seq_init ? host.seq_beta : host.init_beta),
    .entry     (entry_q),
    .table_y   (level.table_y),
    .position  (position_q)
);
