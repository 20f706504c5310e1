// =============================================================================
// dm_tx_valid_bind.sv : binds the valid bit checker at the transmit top
// =============================================================================

bind dm_tx_lane dm_tx_valid_checker #(
    .LANES(LANE_WIDTH)
) u_valid_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .presetn   (presetn),
    .run       (csr.run),
    .slot_valid(slot.valid),
    .sym_valid (symbols.valid),
    .y_valid   (filtered.valid),
    .code_valid(codes.valid),
    .dac_code  (dac_code)
);
