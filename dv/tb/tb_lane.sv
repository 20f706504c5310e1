// =============================================================================
// tb_lane.sv : top-level testbench of the receive lane
// =============================================================================

`timescale 1ns / 10ps

module tb_lane;

  import dm_pkg::*;
  import tb_lane_pkg::*;
  import tb_tests_pkg::*;

  localparam int LANE_WIDTH = tb_lane_pkg::LANES;

  // ---------------------------------------------------------------------------
  // Clock and interface
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;

  always #1 clk = ~clk;

  tb_lane_if #(.LANES(LANE_WIDTH)) lane (.clk(clk));

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  // The synthesized netlist is built at its width and takes no parameter
`ifdef DM_NETLIST
  dm_lane dut (
`else
  dm_lane #(
      .LANE_WIDTH (LANE_WIDTH),
      .MLSE_STATES(tb_lane_pkg::BUILD_STATES)
  ) dut (
`endif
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

  // ---------------------------------------------------------------------------
  // Observation points
  // ---------------------------------------------------------------------------
  // The netlist keeps none of these names, so there the scoreboard compares
  // the ports alone and these signals stay undriven.
`ifndef DM_NETLIST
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
`endif

  // ---------------------------------------------------------------------------
  // Stream protocol
  // ---------------------------------------------------------------------------
  // A beat on the port stays put until it is taken, whatever the resets do,
  // except that rst_n may empty the FIFO.
  property p_beat_held;
    @(posedge clk) disable iff (!lane.rst_n)
    lane.tvalid && !lane.tready |=> lane.tvalid && $stable(lane.tdata) && $stable(lane.tuser);
  endproperty

  a_beat_held :
  assert property (p_beat_held)
  else $error("stream beat withdrawn or changed before it was accepted");

  property p_pready_in_reset;
    @(posedge clk) !lane.presetn && lane.psel && lane.penable |-> !lane.pready;
  endproperty

  a_pready_in_reset :
  assert property (p_pready_in_reset)
  else $error("pready high while presetn is low");

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    tb_runner runner;
    runner = new(lane);
    runner.run();
  end

endmodule
