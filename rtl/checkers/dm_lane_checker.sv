// =============================================================================
// dm_lane_checker.sv : AXI4-Stream master rules at the lane top
// =============================================================================

module dm_lane_checker #(
    parameter int DATA_W = 448,
    parameter int USER_W = 227
) (
    input logic              clk,
    input logic              rst_n,
    input logic              m_axis_tvalid,
    input logic              m_axis_tready,
    input logic [DATA_W-1:0] m_axis_tdata,
    input logic [USER_W-1:0] m_axis_tuser
);

  logic started;

    // Checks start after the first cycle with rst_n low, because the state
  // before it is the random initial state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Stalled beats
  // ---------------------------------------------------------------------------
  // A beat may only leave the port through a handshake or rst_n.
  a_tvalid_held :
  assert property (disable iff (!started || !rst_n)
      m_axis_tvalid && !m_axis_tready && rst_n |=> m_axis_tvalid || !rst_n);

  a_payload_stable :
  assert property (disable iff (!started || !rst_n)
      m_axis_tvalid && !m_axis_tready && rst_n |=>
      !rst_n || ($stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  )));

  // ---------------------------------------------------------------------------
  // Reset and known values
  // ---------------------------------------------------------------------------
  a_tvalid_low_in_reset :
  assert property (disable iff (!started) !rst_n || !$past(rst_n) |-> !m_axis_tvalid);

  a_tvalid_known :
  assert property (disable iff (!started || !rst_n) !$isunknown(m_axis_tvalid));

  a_payload_known :
  assert property (disable iff (!started || !rst_n) m_axis_tvalid |-> !$isunknown(
      {m_axis_tdata, m_axis_tuser}
  ));

endmodule
