// =============================================================================
// dm_tx_squelch_bind.sv : binds the squelch checker
// =============================================================================

bind dm_tx_out dm_tx_squelch_checker #(
    .LANES(LANES)
) u_squelch_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .run       (csr.run),
    .code_valid(code.valid),
    .code      (code.code),
    .dac_code  (dac_code)
);
