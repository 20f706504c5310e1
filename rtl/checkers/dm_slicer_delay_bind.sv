// =============================================================================
// dm_slicer_delay_bind.sv : binds the slicer delay line checker
// =============================================================================

bind dm_slicer_delay dm_slicer_delay_checker #(
    .ADDR_W(ADDR_W)
) u_delay_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (u_ram.wr_en),
    .wr_addr(u_ram.wr_addr),
    .rd_en  (u_ram.rd_en),
    .rd_addr(u_ram.rd_addr)
);
