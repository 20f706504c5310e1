// =============================================================================
// dm_mlse_bind.sv : binds the MLSE and ACS stage checkers
// =============================================================================

bind dm_mlse dm_mlse_checker #(
    .LANES (LANES),
    .STATES(STATES)
) u_mlse_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (ffe_in.valid),
    .enable      (csr.mlse_en),
    .clear       (csr.mlse_clear),
    .in_y        (ffe_in.y),
    .in_y_q      (in_y_q),
    .in_tail_q   (in_tail_q),
    .in_table_q  (in_table_q),
    .in_cfg_q    (in_cfg_q),
    .level_table (level.table_y),
    .group_table (group_table),
    .group_shift (group_shift),
    .stage_margin(margin_travel_q),
    .cfg         (csr.mlse_cfg),
    .out_valid   (mlse_out.valid),
    .out_mlse    (mlse_out.mlse),
    .out_y       (mlse_out.y),
    .out_sym     (mlse_out.sym),
    .out_rel     (mlse_out.rel),
    .merges      (csr.mlse_merges),
    .vectors     (csr.mlse_vectors),
    .out_merges  (merges),
`ifndef DM_MLSE_LIB
    .stage_pm    (g_block[0].g_body.u_block.stage_pm),
    .front_bm    (g_block[0].g_body.u_block.g_stage[0].u_stage.bm_q)
`else
    // A block linked from the library has no reachable internals
    .stage_pm    ('{default: '0}),
    .front_bm    ('{default: '0})
`endif
);

bind dm_mlse_stage dm_mlse_stage_checker #(
    .STATES(STATES)
) u_stage_checker (
    .clk       (clk),
    .pm_in     (pm_in),
    .pm_mid    (pm_mid),
    .last_in   (last_in),
    .last_mid  (last_mid),
    .bm        (bm_q),
    .margin    (margin),
    .pm_out    (pm_out),
    .decision  (decision),
    .low_margin(low_margin)
);
