// =============================================================================
// fakeregfile_64x64.sv : simulation model of the ASAP7 register file macro
// =============================================================================

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int WORDS = 64;

  logic [63:0] memory[WORDS];

  // Write port
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  // Read port
  //
  // The Liberty and LEF give no read-during-write behaviour, so a read of the
  // address written at the same edge returns X, or random bits in the
  // two-state Verilator build. A user that relies on the old or the new word
  // then fails in simulation. Read data holds while ren_in is low.
  always_ff @(posedge rclk) begin
    if (ren_in && wen_in && raddr_in == waddr_in) begin
`ifdef VERILATOR
      rdata_out <= {$urandom, $urandom};
`else
      rdata_out <= 'x;
`endif
    end else if (ren_in) begin
      rdata_out <= memory[raddr_in];
    end
  end

endmodule
