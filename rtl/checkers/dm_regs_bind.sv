// =============================================================================
// dm_regs_bind.sv : binds the register file checker
// =============================================================================

bind dm_regs dm_regs_checker #(
    .STATES(STATES)
) u_regs_checker (
    .clk             (clk),
    .presetn         (presetn),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .select          (select),
    .write           (write),
    .refused         (refused),
    .seq_hold        (loop_csr.seq_hold),
    .irq_status      (irq_status),
    .irq_enable      (irq_enable),
    .irq             (irq),
    .relock          (loop_csr.seq_relock),
    .relock_cmd      (loop_csr.relock_cmd),
    .phase_enable    (phase.enable),
    .phase_code      (phase.code),
    .pi_manual       (pi_manual_q),
    .pi_code         (pi_code),
    .cal_enable      (cal.enable),
    .cal_trim        (cal.trim),
    .trim            (trim_q),
    .skew_trim       (skew_trim),
    .monitor_command (monitor_csr.snapshot | monitor_csr.clear | monitor_csr.hist_start),
    .hist_index_write(monitor_csr.index_write),
    .hist_data_read  (monitor_csr.data_read),
    .level_entry     (level_host.entry),
    .level_wr        (level_host.wr),
    .level_wr_index  (level_host.wr_index),
    .level_wr_bytes  (level_host.wr_bytes),
    .level_init_beta (level_host.init_beta),
    .adapt_init_beta (loop_csr.adapt_cfg.init_beta),
    .target_beta     (target.beta)
);
