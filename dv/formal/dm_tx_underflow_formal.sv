// =============================================================================
// dm_tx_underflow_formal.sv : underflow count against the stream events
// =============================================================================

module dm_tx_underflow_formal
  import dm_pkg::APB_ADDR_W;
  import dm_pkg::APB_DATA_W;
  import dm_pkg::APB_STRB_W;
  import dm_pkg::COUNT_W;
  import dm_tx_pkg::*;
#(
    parameter int LANES = 32
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  presetn,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [           2:0] pprot,
    input logic                  underflow,
    input logic                  started
);

  localparam logic [APB_ADDR_W-1:0] ADDR_UNDERFLOWS     = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_UNDERFLOW_CTRL = 12'h024;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  dm_tx_csr_if csr ();

  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  dm_tx_regs #(
      .LANES(LANES)
  ) u_unit (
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

  // The stream input raises underflow in cycle v + 1 for a fill vector in
  // slot v, so every pulse here stands for one fill vector.
  assign csr.underflow = underflow;
  assign csr.started   = started;

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic up_q = 1'b0;

  always_ff @(posedge clk) begin
    up_q <= 1'b1;
  end

  always_comb begin
    if (!up_q) begin
      assume (!presetn);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference counter
  // ---------------------------------------------------------------------------
  logic                  access;
  logic                  clear;
  logic [   COUNT_W-1:0] count_q;
  logic [APB_ADDR_W-1:0] word;

  assign access = psel && penable && presetn;
  assign word   = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign clear  = access && pwrite && word == ADDR_UNDERFLOW_CTRL && pstrb[0] && pwdata[0];

  always_ff @(posedge clk) begin
    if (!presetn) begin
      count_q <= '0;
    end else if (underflow) begin
      count_q <= clear ? COUNT_W'(1) : (count_q == '1) ? count_q : count_q + 1'b1;
    end else if (clear) begin
      count_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (up_q && access && !pwrite && word == ADDR_UNDERFLOWS) begin
      assert (prdata == count_q);
      assert (!pslverr);
    end
  end

endmodule
