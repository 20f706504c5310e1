// =============================================================================
// dm_seq_bind.sv : binds the link sequencer checker
// =============================================================================

bind dm_seq dm_seq_checker u_seq_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .lane_en     (csr.lane_en),
    .los         (csr.los),
    .cfg         (loop_csr.seq_cfg),
    .gear_time   (loop_csr.adapt_cfg.gear_time),
    .relock_cmd  (loop_csr.relock_cmd),
    .state       (seq.state),
    .active      (seq.active),
    .locked      (seq.locked),
    .acq_start   (seq.acq_start),
    .cdr_run     (seq.cdr_run),
    .cdr_late    (seq.cdr_late),
    .track_gains (seq.track_gains),
    .adapt_allow (seq.adapt_allow),
    .mlse_mode   (seq.mlse_mode),
    .mlse_en     (seq.mlse_en),
    .path_mlse   (seq.path_mlse),
    .freq_preset (seq.freq_preset),
    .freq_bin    (seq.freq_bin),
    .adapt_enable(coef.adapt_enable),
    .seq_preset  (coef.seq_preset),
    .seq_shadow  (coef.seq_shadow),
    .seq_init    (level.seq_init),
    .cause       (loop_csr.seq_cause),
    .bin         (loop_csr.seq_bin),
    .relocks     (loop_csr.seq_relocks),
    .lock_time   (loop_csr.seq_lock_time),
    .relock      (loop_csr.seq_relock)
);
