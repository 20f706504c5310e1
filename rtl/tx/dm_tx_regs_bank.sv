// =============================================================================
// dm_tx_regs_bank.sv : active bank with its commit countdown
// =============================================================================

module dm_tx_regs_bank #(
    parameter int               WIDTH = 1,
    parameter int               LAG   = 1,
    parameter logic [WIDTH-1:0] RESET = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             presetn,
    input  logic             commit,
    input  logic [WIDTH-1:0] shadow,
    output logic             pending,
    output logic             done,
    output logic [WIDTH-1:0] active
);

  localparam int COUNT_W = $clog2(LAG + 1);

  localparam logic [COUNT_W-1:0] COUNT_START = COUNT_W'(LAG);
  localparam logic [COUNT_W-1:0] COUNT_LAST  = COUNT_W'(1);

  logic [COUNT_W-1:0] count_q;

  // ---------------------------------------------------------------------------
  // Countdown
  // ---------------------------------------------------------------------------
  // A commit still pending when rst_n falls is copied at the end of that
  // cycle, so every slot after the reset sees the new bank. The register file
  // refuses commits while rst_n is low, so no commit starts in that cycle.
  assign pending = count_q != '0;
  assign done    = pending && (count_q == COUNT_LAST || !rst_n);

  always_ff @(posedge clk) begin
    if (!presetn) begin
      count_q <= '0;
    end else if (commit) begin
      count_q <= COUNT_START;
    end else if (done) begin
      count_q <= '0;
    end else if (pending) begin
      count_q <= count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Active copy
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!presetn) begin
      active <= RESET;
    end else if (done) begin
      active <= shadow;
    end
  end

endmodule
