// =============================================================================
// dm_tx_stream_bind.sv : binds the transmit stream checker
// =============================================================================

bind dm_tx_stream_in dm_tx_stream_checker #(
    .LANES(LANES)
) u_stream_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .run          (csr.run),
    .source       (csr.source),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .slot_valid   (slot.valid),
    .slot_fill    (slot.fill),
    .slot_source  (slot.source),
    .slot_data    (slot.data),
    .underflow    (csr.underflow),
    .started      (csr.started)
);
