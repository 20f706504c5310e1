// =============================================================================
// dm_tx_stream_checker.sv : transmit stream handshake and slot assertions
// =============================================================================

module dm_tx_stream_checker
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input logic               clk,
    input logic               rst_n,
    input logic               run,
    input tx_source_e         source,
    input logic               s_axis_tvalid,
    input logic               s_axis_tready,
    input logic [2*LANES-1:0] s_axis_tdata,
    input logic               slot_valid,
    input logic               slot_fill,
    input tx_source_e         slot_source,
    input logic [2*LANES-1:0] slot_data,
    input logic               underflow,
    input logic               started
);

  // Checks start after the first cycle with rst_n low, because the state
  // before it is the random initial state. The flag itself starts at 0.
  logic checking;

  initial begin
    checking = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      checking <= 1'b1;
    end
  end

  logic accept;
  logic data_mode;

  assign accept    = s_axis_tvalid && s_axis_tready;
  assign data_mode = source == TX_SOURCE_STREAM;

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  a_tready_is_run :
  assert property (disable iff (!checking) s_axis_tready == run)
  else $error("tready differs from the running state");

  a_tready_known :
  assert property (disable iff (!checking) !$isunknown(s_axis_tready));

  // ---------------------------------------------------------------------------
  // Slot taken exactly when accepted
  // ---------------------------------------------------------------------------
  a_beat_becomes_slot :
  assert property (disable iff (!checking)
      accept && data_mode |=> slot_valid && !slot_fill && slot_source == TX_SOURCE_STREAM &&
                              slot_data == $past(s_axis_tdata))
  else $error("accepted beat did not become the next slot");

  a_stream_slot_from_beat :
  assert property (disable iff (!checking)
      slot_valid && !slot_fill && slot_source == TX_SOURCE_STREAM |-> $past(accept && data_mode))
  else $error("stream slot without an accepted beat");

  a_generated_slot :
  assert property (disable iff (!checking)
      run && !data_mode |=> slot_valid && !slot_fill && slot_source == $past(source))
  else $error("PRBS or pattern slot missing");

  a_stopped_slot :
  assert property (disable iff (!checking) !run |=> !slot_valid)
  else $error("slot valid after a cycle in which the lane did not run");

  // ---------------------------------------------------------------------------
  // Underflow and started state
  // ---------------------------------------------------------------------------
  a_fill_is_underflow :
  assert property (disable iff (!checking) slot_fill == underflow);

  a_fill_without_beat :
  assert property (disable iff (!checking)
      slot_fill |-> slot_valid && $past(run && data_mode && !s_axis_tvalid && started))
  else $error("fill vector without an underflow");

  a_underflow_fills :
  assert property (disable iff (!checking)
      run && data_mode && !s_axis_tvalid && started && $past(data_mode) |=> slot_valid && slot_fill)
  else $error("underflow without a fill vector");

  a_started_by_beat :
  assert property (disable iff (!checking) accept && data_mode |=> started);

  a_stopped_not_started :
  assert property (disable iff (!checking) !run |=> !started);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_tx_underflow :
  cover property (disable iff (!checking) underflow);

  c_tx_gap_before_start :
  cover property (disable iff (!checking)
                  run && source == TX_SOURCE_STREAM && !s_axis_tvalid && !started);

  c_tx_source_switch :
  cover property (disable iff (!checking) run && $past(run) && source != $past(source));

endmodule
