// =============================================================================
// tb_octal_if.sv : ports of one lane in the eight-lane testbench
// =============================================================================

interface tb_octal_if #(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input logic clk
);

  import dm_pkg::*;

  // ---------------------------------------------------------------------------
  // Resets and ADC
  // ---------------------------------------------------------------------------
  logic                            rst_n;
  logic                            presetn;
  logic [LANES-1:0][SAMPLE_W-1:0]  adc_sample;
  logic [PI_W-1:0]                 pi_code;
  logic [SLICES-1:0][TRIM_W-1:0]   skew_trim;

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic [APB_ADDR_W-1:0]           paddr;
  logic [APB_DATA_W-1:0]           pwdata;
  logic [APB_STRB_W-1:0]           pstrb;
  logic [2:0]                      pprot;
  logic [APB_DATA_W-1:0]           prdata;
  logic                            pready;
  logic                            pslverr;

  // ---------------------------------------------------------------------------
  // Stream and interrupt
  // ---------------------------------------------------------------------------
  logic                            tvalid;
  logic                            tready;
  logic [SYM_W*LANES-1:0]          tdata;
  logic [LANES+TUSER_STATUS_W-1:0] tuser;
  logic                            irq;

endinterface
