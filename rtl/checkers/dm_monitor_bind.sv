// =============================================================================
// dm_monitor_bind.sv : binds the monitor checker
// =============================================================================

bind dm_monitor dm_monitor_checker #(
    .LANES (LANES),
    .STATES(STATES)
) u_monitor_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (csr.clear),
    .snapshot       (csr.snapshot),
    .hist_start     (csr.hist_start),
    .live           (u_counters.live_q),
    .counters       (csr.counters),
    .hist_state     (u_hist.state_q),
    .hist_shown     (csr.hist_state),
    .hist_data      (csr.hist_data),
    .hist_write     (u_hist.wr_en),
    .hist_write_addr(u_hist.wr_addr),
    .hist_read      (u_hist.rd_en),
    .hist_read_addr (u_hist.rd_addr),
    .hist_sample    (u_hist.c_valid_q),
    .hist_forward   (u_hist.forward_valid_q && u_hist.forward_addr_q == u_hist.c_word),
    .hist_ready     (u_hist.ready_q),
    .hist_position  (u_hist.position_q),
    .snr_position   (u_snr.position_q),
    .snr_signal     (u_snr.signal),
    .snr_error      (u_snr.error),
    .snr_db         (u_snr.db),
    .snr_windows    (u_snr.windows)
);
