// =============================================================================
// dm_tx_lane.sv : PAM4 transmit lane top
// =============================================================================

module dm_tx_lane
  import dm_pkg::APB_ADDR_W;
  import dm_pkg::APB_DATA_W;
  import dm_pkg::APB_STRB_W;
  import dm_tx_pkg::*;
#(
    parameter int LANE_WIDTH = dm_pkg::LANE_WIDTH_DEFAULT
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

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  dm_tx_csr_if csr ();
  dm_tx_slot_if #(.LANES(LANE_WIDTH)) slot ();
  dm_tx_sym_if #(.LANES(LANE_WIDTH)) symbols ();
  dm_tx_y_if #(.LANES(LANE_WIDTH)) filtered ();
  dm_tx_code_if #(.LANES(LANE_WIDTH)) codes ();

  // ---------------------------------------------------------------------------
  // Data path
  // ---------------------------------------------------------------------------
  dm_tx_stream_in #(
      .LANES(LANE_WIDTH)
  ) u_stream_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .csr          (csr),
      .slot         (slot)
  );

  dm_tx_encoder #(
      .LANES(LANE_WIDTH)
  ) u_encoder (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .slot (slot),
      .sym  (symbols)
  );

  dm_tx_ffe #(
      .LANES(LANE_WIDTH)
  ) u_ffe (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .sym  (symbols),
      .y    (filtered)
  );

  dm_tx_predist #(
      .LANES(LANE_WIDTH)
  ) u_predist (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .y    (filtered),
      .code (codes)
  );

  dm_tx_out #(
      .LANES(LANE_WIDTH)
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .csr     (csr),
      .code    (codes),
      .dac_code(dac_code)
  );

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  dm_tx_regs #(
      .LANES(LANE_WIDTH)
  ) u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .presetn(presetn),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .csr    (csr)
  );

endmodule
