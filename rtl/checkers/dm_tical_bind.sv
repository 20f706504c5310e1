// =============================================================================
// dm_tical_bind.sv : binds the calibration checker
// =============================================================================

bind dm_tical dm_tical_checker u_tical_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .enable      (csr.cfg.enable),
    .manual      (csr.manual),
    .host_offset (csr.offset),
    .host_gain   (csr.gain),
    .host_trim   (csr.trim),
    .processing  (u_engine.processing_q),
    .commit      (u_engine.commit),
    .offset_state(offset_state),
    .gain_state  (gain_state),
    .trim_state  (trim_state),
    .cal_offset  (cal.offset),
    .cal_gain    (cal.gain),
    .cal_trim    (cal.trim),
    .saturated   (csr.saturated),
    .updates     (csr.updates)
);
