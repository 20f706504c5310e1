// =============================================================================
// dm_lane_bind.sv : binds the lane top checker
// =============================================================================

bind dm_lane dm_lane_checker #(
    .DATA_W(dm_pkg::SYM_W * LANE_WIDTH),
    .USER_W(LANE_WIDTH + dm_pkg::TUSER_STATUS_W)
) u_lane_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser)
);
