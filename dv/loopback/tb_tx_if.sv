// =============================================================================
// tb_tx_if.sv : transmit lane ports for the loopback testbench
// =============================================================================

interface tb_tx_if #(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input logic clk
);

  // ---------------------------------------------------------------------------
  // Resets, stream and DAC
  // ---------------------------------------------------------------------------
  logic                 rst_n;
  logic                 presetn;
  logic                 tvalid;
  logic                 tready;
  logic [2*LANES-1:0]   tdata;
  logic [8*LANES-1:0]   dac_code;

  // ---------------------------------------------------------------------------
  // APB and interrupt
  // ---------------------------------------------------------------------------
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic [11:0]          paddr;
  logic [31:0]          pwdata;
  logic [3:0]           pstrb;
  logic [2:0]           pprot;
  logic [31:0]          prdata;
  logic                 pready;
  logic                 pslverr;
  logic                 irq;

endinterface
