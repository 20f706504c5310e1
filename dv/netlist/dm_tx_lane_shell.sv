// =============================================================================
// dm_tx_lane_shell.sv : width-checked shell around the transmit netlist
// =============================================================================

// The testbench sets LANE_WIDTH on the lane, which the netlist no longer has,
// so this shell takes the top's name and passes the ports straight through.
module dm_tx_lane
  import dm_pkg::APB_ADDR_W;
  import dm_pkg::APB_DATA_W;
  import dm_pkg::APB_STRB_W;
  import dm_tx_pkg::*;
#(
    parameter int LANE_WIDTH = 32
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        presetn,
    input  logic                        s_axis_tvalid,
    output logic                        s_axis_tready,
    input  logic [SYM_W*LANE_WIDTH-1:0] s_axis_tdata,
    output logic [DAC_W*LANE_WIDTH-1:0] dac_code,
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic [      APB_ADDR_W-1:0] paddr,
    input  logic [      APB_DATA_W-1:0] pwdata,
    input  logic [      APB_STRB_W-1:0] pstrb,
    input  logic [                 2:0] pprot,
    output logic [      APB_DATA_W-1:0] prdata,
    output logic                        pready,
    output logic                        pslverr,
    output logic                        irq
);

  if (LANE_WIDTH != 32) begin : g_width
    $error("the transmit netlist is synthesized at LANE_WIDTH 32");
  end

  dm_tx_lane_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .presetn      (presetn),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .dac_code     (dac_code),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

endmodule
