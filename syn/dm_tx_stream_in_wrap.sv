// =============================================================================
// dm_tx_stream_in_wrap.sv : flat-port wrapper of the transmit stream input
// =============================================================================

module dm_tx_stream_in_wrap
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               s_axis_tvalid,
    output logic               s_axis_tready,
    input  logic [2*LANES-1:0] s_axis_tdata,
    input  logic               csr_run,
    input  tx_source_e         csr_source,
    input  logic               csr_precode,
    output logic               csr_underflow,
    output logic               csr_started,
    output logic               slot_valid,
    output logic               slot_fill,
    output tx_source_e         slot_source,
    output logic               slot_precode,
    output logic [2*LANES-1:0] slot_data
);

  dm_tx_csr_if csr ();
  dm_tx_slot_if #(.LANES(LANES)) slot ();

  assign csr.run     = csr_run;
  assign csr.source  = csr_source;
  assign csr.precode = csr_precode;

  dm_tx_stream_in #(
      .LANES(LANES)
  ) u_unit (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .csr          (csr),
      .slot         (slot)
  );

  assign csr_underflow = csr.underflow;
  assign csr_started   = csr.started;

  assign slot_valid    = slot.valid;
  assign slot_fill     = slot.fill;
  assign slot_source   = slot.source;
  assign slot_precode  = slot.precode;
  assign slot_data     = slot.data;

endmodule
