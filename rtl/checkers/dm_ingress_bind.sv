// =============================================================================
// dm_ingress_bind.sv : binds the ingress checker
// =============================================================================

bind dm_ingress dm_ingress_checker #(
    .LANES(LANES)
) u_ingress_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (raw.valid),
    .out_valid   (out.valid),
    .out_sample  (out.sample),
    .los_win_log2(csr.los_cfg.win_log2),
    .los         (csr.los)
);
