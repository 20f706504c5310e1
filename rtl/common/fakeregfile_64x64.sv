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

  logic [63:0] memory  [WORDS];
  logic [63:0] overlap;

  // The Liberty and LEF give no read-during-write behaviour, so a read of the
  // word being written returns X. A two-state simulator gets random bits
  // instead, which match neither the old nor the new word.
  function automatic logic [63:0] undefined_word();
`ifdef VERILATOR
    return {$urandom, $urandom};
`else
    return 'x;
`endif
  endfunction

  // Write under mask, a set mask bit writes that bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  // Bits written in the cycle of the read
  assign overlap = (wen_in && waddr_in == raddr_in) ? wmask_in : '0;

  // Registered read
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (memory[raddr_in] & ~overlap) | (undefined_word() & overlap);
    end
  end

endmodule
