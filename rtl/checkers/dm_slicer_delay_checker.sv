// =============================================================================
// dm_slicer_delay_checker.sv : delay line RAM ports kept apart
// =============================================================================

module dm_slicer_delay_checker #(
    parameter int ADDR_W = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // ---------------------------------------------------------------------------
  // Start of checking
  // ---------------------------------------------------------------------------
  // Checks start after the first cycle with rst_n low, because the addresses
  // hold the random initial state before it. The flag starts at 0.
  logic started;

  initial begin
    started = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Read off the written word
  // ---------------------------------------------------------------------------
  // The RAM returns an undefined word for a read of the address it writes in
  // the same cycle, and the delay line has no forwarding.
  a_ports_apart :
  assert property (disable iff (!started || !rst_n) wr_en && rd_en |-> wr_addr != rd_addr)
  else $error("delay line read the word being written");

endmodule
