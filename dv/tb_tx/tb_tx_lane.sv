// =============================================================================
// tb_tx_lane.sv : top-level testbench of the transmit lane
// =============================================================================

`timescale 1ns / 10ps

module tb_tx_lane;

  import tb_tx_pkg::*;
  import tb_tx_tests_pkg::*;

  localparam int LANE_WIDTH = tb_tx_pkg::LANES;

  // ---------------------------------------------------------------------------
  // Clock and interface
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;

  always #1 clk = ~clk;

  tb_tx_if #(.LANES(LANE_WIDTH)) lane (.clk(clk));

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  dm_tx_lane #(
      .LANE_WIDTH(LANE_WIDTH)
  ) dut (
      .clk          (clk),
      .rst_n        (lane.rst_n),
      .presetn      (lane.presetn),
      .s_axis_tvalid(lane.tvalid),
      .s_axis_tready(lane.tready),
      .s_axis_tdata (lane.tdata),
      .dac_code     (lane.dac_code),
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
      .irq          (lane.irq)
  );

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    tb_tx_runner runner;
    runner = new(lane);
    runner.run();
  end

endmodule
