// =============================================================================
// dm_cdr_bind.sv : binds the clock recovery checker
// =============================================================================

bind dm_cdr dm_cdr_checker #(
    .LANES (LANES),
    .STATES(STATES),
    .SUM_W (SUM_W)
) u_cdr_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .presetn         (presetn),
    .early_valid     (early_tap.valid),
    .early_y         (early_tap.y),
    .early_sym       (early_tap.sym),
    .late_valid      (late_tap.valid),
    .late_y          (late_tap.y),
    .late_sym        (late_tap.sym),
    .scale           (target.scale),
    .table_y         (levels.table_y),
    .seq_active      (seq.active),
    .seq_acq_start   (seq.acq_start),
    .seq_cdr_run     (seq.cdr_run),
    .seq_cdr_late    (seq.cdr_late),
    .seq_cdr_hold    (seq.cdr_hold),
    .seq_track_gains (seq.track_gains),
    .seq_freq_preset (seq.freq_preset),
    .seq_freq_bin    (seq.freq_bin),
    .seq_rank        (seq.rank),
    .cdr_cfg         (loop_csr.cdr_cfg),
    .rank_step       (loop_csr.seq_cfg.rank_step),
    .pi_manual       (loop_csr.pi_manual),
    .auto_en         (loop_csr.seq_cfg.auto_en),
    .update_count    (update_count_q),
    .carry_y         (carry_y_q),
    .carry_sym       (carry_sym_q),
    .carry_sym_before(carry_sym_before),
    .carry_expect    (carry_expect_q),
    .sum             (sum_q),
    .freq            (freq_q),
    .phase           (phase_q),
    .phase_enable    (phase.enable),
    .phase_code      (phase.code),
    .prop_valid      (phase.prop_valid),
    .prop            (phase.prop)
);
