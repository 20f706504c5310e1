// =============================================================================
// dm_tx_regs_wrap.sv : flat-port wrapper of the transmit register file
// =============================================================================

module dm_tx_regs_wrap
  import dm_pkg::APB_ADDR_W;
  import dm_pkg::APB_DATA_W;
  import dm_pkg::APB_STRB_W;
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    presetn,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [  APB_STRB_W-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,
    output logic                    irq,
    output logic                    csr_run,
    output tx_source_e              csr_source,
    output logic                    csr_precode,
    output logic [TX_PATTERN_W-1:0] csr_pattern,
    output logic [  PRBS_ORDER-1:0] csr_seed,
    output tx_ffe_set_t             csr_ffe_set,
    output pd_table_t               csr_pd_table,
    input  logic                    csr_underflow,
    input  logic                    csr_started
);

  dm_tx_csr_if csr ();

  assign csr.underflow = csr_underflow;
  assign csr.started   = csr_started;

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

  assign csr_run      = csr.run;
  assign csr_source   = csr.source;
  assign csr_precode  = csr.precode;
  assign csr_pattern  = csr.pattern;
  assign csr_seed     = csr.seed;
  assign csr_ffe_set  = csr.ffe_set;
  assign csr_pd_table = csr.pd_table;

endmodule
