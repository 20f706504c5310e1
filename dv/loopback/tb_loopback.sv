// =============================================================================
// tb_loopback.sv : transmit lane into the receive lane through the models
// =============================================================================

`timescale 1ns / 10ps

module tb_loopback;

  import dm_pkg::*;
  import tb_lane_pkg::*;
  import tb_loopback_pkg::*;

  localparam int LANE_WIDTH = tb_lane_pkg::LANES;

  // ---------------------------------------------------------------------------
  // Clock and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;

  always #1 clk = ~clk;

  tb_lane_if #(.LANES(LANE_WIDTH)) lane (.clk(clk));
  tb_tx_if #(.LANES(LANE_WIDTH)) tx (.clk(clk));

  // ---------------------------------------------------------------------------
  // Transmit lane
  // ---------------------------------------------------------------------------
  dm_tx_lane #(
      .LANE_WIDTH(LANE_WIDTH)
  ) tx_dut (
      .clk          (clk),
      .rst_n        (tx.rst_n),
      .presetn      (tx.presetn),
      .s_axis_tvalid(tx.tvalid),
      .s_axis_tready(tx.tready),
      .s_axis_tdata (tx.tdata),
      .dac_code     (tx.dac_code),
      .psel         (tx.psel),
      .penable      (tx.penable),
      .pwrite       (tx.pwrite),
      .paddr        (tx.paddr),
      .pwdata       (tx.pwdata),
      .pstrb        (tx.pstrb),
      .pprot        (tx.pprot),
      .prdata       (tx.prdata),
      .pready       (tx.pready),
      .pslverr      (tx.pslverr),
      .irq          (tx.irq)
  );

  // ---------------------------------------------------------------------------
  // Receive lane
  // ---------------------------------------------------------------------------
  dm_lane #(
      .LANE_WIDTH(LANE_WIDTH)
  ) dut (
      .clk          (clk),
      .rst_n        (lane.rst_n),
      .presetn      (lane.presetn),
      .adc_sample   (lane.adc_sample),
      .pi_code      (lane.pi_code),
      .skew_trim    (lane.skew_trim),
      .psel         (lane.psel),
      .penable      (lane.penable),
      .pwrite       (lane.pwrite),
      .paddr        (lane.paddr),
      .pwdata       (lane.pwdata),
      .pstrb        (lane.pstrb),
      .pprot        (lane.pprot),
      .prdata       (lane.prdata),
      .pready       (lane.pready),
      .pslverr      (lane.pslverr),
      .m_axis_tvalid(lane.tvalid),
      .m_axis_tready(lane.tready),
      .m_axis_tdata (lane.tdata),
      .m_axis_tuser (lane.tuser),
      .irq          (lane.irq)
  );

  // Points inside the receive lane that its scoreboard compares
  assign lane.ffe_valid   = dut.ffe_out.valid;
  assign lane.ffe_y       = dut.ffe_out.y;
  assign lane.early_valid = dut.early_tap.valid;
  assign lane.early_y     = dut.early_tap.y;
  assign lane.early_sym   = dut.early_tap.sym;
  assign lane.early_rel   = dut.early_tap.rel;
  assign lane.mlse_valid  = dut.mlse_out.valid;
  assign lane.mlse_sym    = dut.mlse_out.sym;
  assign lane.mlse_rel    = dut.mlse_out.rel;
  assign lane.late_valid  = dut.late_tap.valid;
  assign lane.late_mlse   = dut.late_tap.mlse;
  assign lane.late_y      = dut.late_tap.y;
  assign lane.late_sym    = dut.late_tap.sym;
  assign lane.late_rel    = dut.late_tap.rel;

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    tb_loopback_runner runner;
    runner = new(lane, tx);
    runner.run();
  end

endmodule
