// =============================================================================
// dm_ingress_checker.sv : ingress latency, reset and status assertions
// =============================================================================

module dm_ingress_checker
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           in_valid,
    input logic                           out_valid,
    input logic [LANES-1:0][SAMPLE_W-1:0] out_sample,
    input logic                           los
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

endmodule
