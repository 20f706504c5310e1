// =============================================================================
// tb_tx_if.sv : transmit lane ports for the testbench
// =============================================================================

interface tb_tx_if #(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input logic clk
);

  import dm_pkg::*;

  // ---------------------------------------------------------------------------
  // Resets and stream
  // ---------------------------------------------------------------------------
  logic                          rst_n;
  logic                          presetn;
  logic                          tvalid;
  logic                          tready;
  logic [SYM_W*LANES-1:0]        tdata;

  // ---------------------------------------------------------------------------
  // DAC
  // ---------------------------------------------------------------------------
  logic [8*LANES-1:0]            dac_code;

  // ---------------------------------------------------------------------------
  // APB and interrupt
  // ---------------------------------------------------------------------------
  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic [APB_ADDR_W-1:0]         paddr;
  logic [APB_DATA_W-1:0]         pwdata;
  logic [APB_STRB_W-1:0]         pstrb;
  logic [2:0]                    pprot;
  logic [APB_DATA_W-1:0]         prdata;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;

endinterface
