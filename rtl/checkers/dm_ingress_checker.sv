// =============================================================================
// dm_ingress_checker.sv : ingress latency, reset and status assertions
// =============================================================================

module dm_ingress_checker
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               in_valid,
    input logic                               out_valid,
    input logic [    LANES-1:0][SAMPLE_W-1:0] out_sample,
    input logic [LOS_WIN_W-1:0]               los_win_log2,
    input logic                               los
);

  // ---------------------------------------------------------------------------
  // Fixed latency
  // ---------------------------------------------------------------------------
  // A reset within the last four cycles empties the pipeline, so its $past
  // terms clear the expected valid.
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == ($past(
      in_valid, 4
  ) && $past(
      rst_n, 4
  ) && $past(
      rst_n, 3
  ) && $past(
      rst_n, 2
  ) && $past(
      rst_n, 1
  )))
  else $error("ingress output valid is not the input valid four cycles earlier");

  // ---------------------------------------------------------------------------
  // Cleared data
  // ---------------------------------------------------------------------------
  a_invalid_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> out_sample == '0)
  else $error("ingress output carries data without valid");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_valid, los, out_sample}))
  else $error("ingress output unknown after reset");

  // ---------------------------------------------------------------------------
  // Loss of signal
  // ---------------------------------------------------------------------------
  a_los_reset :
  assert property (@(posedge clk) !rst_n |=> los)
  else $error("LOS not asserted after rst_n");

  // The windows are followed two cycles behind the output valid, where the
  // detector takes each window's length, and a change of LOS must come three
  // cycles after a window ends.
  localparam int POSITION_W = (1 << LOS_WIN_W) - 1;

  logic [           1:0] window_valid_q;
  logic [POSITION_W-1:0] window_position;
  logic [ LOS_WIN_W-1:0] window_log2_q;
  logic [ LOS_WIN_W-1:0] window_log2;
  logic                  window_end;
  logic [           2:0] window_end_q;

  assign window_log2 = window_position == '0 ? los_win_log2 : window_log2_q;
  assign window_end  = window_valid_q[1] && window_position == POSITION_W'((1 << window_log2) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_valid_q  <= '0;
      window_position <= '0;
      window_log2_q   <= '0;
      window_end_q    <= '0;
    end else begin
      window_valid_q <= {window_valid_q[0], out_valid};
      window_end_q   <= {window_end_q[1:0], window_end};
      if (window_valid_q[1]) begin
        window_log2_q   <= window_log2;
        window_position <= window_end ? '0 : window_position + 1'b1;
      end
    end
  end

  a_los_window_end :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      los
  ) |-> window_end_q[2])
  else $error("LOS changed other than three cycles after a window ended");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  c_los_assert :
  cover property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && los && !$past(los));

  c_los_deassert :
  cover property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !los && $past(los));

endmodule
