// =============================================================================
// dm_tx_regs_bind.sv : binds the transmit register file checker
// =============================================================================

bind dm_tx_regs dm_tx_regs_checker #(
    .IRQ_W(IRQ_W)
) u_regs_checker (
    .clk         (clk),
    .presetn     (presetn),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .write_enable(write_enable),
    .irq_status  (irq_status_q),
    .irq_enable  (irq_enable_q),
    .irq         (irq)
);
