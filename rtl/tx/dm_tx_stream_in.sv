// =============================================================================
// dm_tx_stream_in.sv : AXI4-Stream slave and input slot register
// =============================================================================

module dm_tx_stream_in
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [2*LANES-1:0]   s_axis_tdata,
           dm_tx_csr_if.stream   csr,
           dm_tx_slot_if.src     slot
);

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  logic accept;
  logic data_mode;
  logic take;

  assign s_axis_tready = csr.run;
  assign accept        = s_axis_tvalid && csr.run;
  assign data_mode     = csr.source == TX_SOURCE_STREAM;
  assign take          = accept && data_mode;

  // ---------------------------------------------------------------------------
  // Started state
  // ---------------------------------------------------------------------------
  tx_source_e source_last_q;
  logic       switch_to_stream;
  logic       started_q;
  logic       started_before;
  logic       underflow;
  logic       slot_valid;

  always_ff @(posedge clk) begin
    source_last_q <= csr.source;
  end

  assign switch_to_stream = data_mode && source_last_q != TX_SOURCE_STREAM;
  assign started_before   = started_q && !switch_to_stream;
  assign underflow        = csr.run && data_mode && !s_axis_tvalid && started_before;
  assign slot_valid       = csr.run && (!data_mode || s_axis_tvalid || started_before);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= csr.run && (started_before || take);
    end
  end

  // ---------------------------------------------------------------------------
  // Slot register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot.valid <= 1'b0;
      slot.fill  <= 1'b0;
    end else begin
      slot.valid <= slot_valid;
      slot.fill  <= underflow;
    end
  end

  always_ff @(posedge clk) begin
    slot.source  <= csr.source;
    slot.precode <= csr.precode;
  end

  // Beat bits load only on a beat the slot keeps
  always_ff @(posedge clk) begin
    if (take) begin
      slot.data <= s_axis_tdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Events toward the register file
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.underflow <= 1'b0;
    end else begin
      csr.underflow <= underflow;
    end
  end

  assign csr.started = started_q;

endmodule
