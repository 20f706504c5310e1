// =============================================================================
// dm_tx_regs_checker.sv : transmit APB4 slave and interrupt assertions
// =============================================================================

module dm_tx_regs_checker
  import dm_pkg::APB_DATA_W;
#(
    parameter int IRQ_W = 3
) (
    input logic                  clk,
    input logic                  presetn,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  write_enable,
    input logic [     IRQ_W-1:0] irq_status,
    input logic [     IRQ_W-1:0] irq_enable,
    input logic                  irq
);

  // Checks start after the first cycle with presetn low, because the state
  // before it is the random initial state. The flag itself starts at 0.
  logic checking;

  initial begin
    checking = 1'b0;
  end

  always @(posedge clk) begin
    if (!presetn) begin
      checking <= 1'b1;
    end
  end

  logic access;

  assign access = psel && penable;

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Slave response
  // ---------------------------------------------------------------------------
  a_pready_is_presetn :
  assert property (disable iff (!checking) pready == presetn);

  a_idle_bus_quiet :
  assert property (disable iff (!checking) !access |-> prdata == '0 && !pslverr)
  else $error("prdata or pslverr outside an access phase");

  a_no_transfer_in_reset :
  assert property (disable iff (!checking) !presetn |-> !pslverr && prdata == '0 && !write_enable);

  a_write_in_access :
  assert property (disable iff (!checking) write_enable |-> access && pwrite && presetn && !pslverr);

  a_response_known :
  assert property (disable iff (!checking) !$isunknown({pready, pslverr, irq}));

  a_prdata_known :
  assert property (disable iff (!checking) access && !pwrite |-> !$isunknown(prdata));

  // ---------------------------------------------------------------------------
  // Interrupt output
  // ---------------------------------------------------------------------------
  a_irq_follows_status :
  assert property (disable iff (!checking) $past(presetn) && presetn |-> irq == $past(|(irq_status & irq_enable)));

  a_irq_reset :
  assert property (disable iff (!checking) !$past(presetn) |-> !irq && irq_status == '0);

endmodule
