// =============================================================================
// dm_slicer_delay.sv : slicer path delay line matched to the MLSE
// =============================================================================

module dm_slicer_delay
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  logic [LANES-1:0][  Y_W-1:0] in_y,
    input  logic [LANES-1:0][SYM_W-1:0] in_sym,
    input  logic [LANES-1:0]            in_rel,
    output logic                        out_valid,
    output logic [LANES-1:0][  Y_W-1:0] out_y,
    output logic [LANES-1:0][SYM_W-1:0] out_sym,
    output logic [LANES-1:0]            out_rel
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  // The input is the slicer register, one cycle after the FFE output, and the
  // output must arrive MLSE_LATENCY cycles after the FFE output. The RAM read
  // register supplies the last cycle, so the word is read back RAM_DEPTH - 1
  // cycles after it was written.
  localparam int DELAY = MLSE_LATENCY - 1;
  localparam int RAM_DEPTH = DELAY;
  localparam int ADDR_W = $clog2(RAM_DEPTH);
  localparam int Y_BITS = LANES * Y_W;
  localparam int SYM_BITS = LANES * SYM_W;
  localparam int WORD_W = Y_BITS + SYM_BITS + LANES;

  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(RAM_DEPTH - 1);

  // ---------------------------------------------------------------------------
  // Addresses
  // ---------------------------------------------------------------------------
  // The read address runs one word ahead of the write address, because the
  // RAM leaves a read of the word being written undefined.
  logic [ADDR_W-1:0] wr_addr;
  logic [ADDR_W-1:0] rd_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_addr <= '0;
      rd_addr <= ADDR_W'(1);
    end else begin
      wr_addr <= rd_addr;
      rd_addr <= (rd_addr == LAST_ADDR) ? '0 : rd_addr + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  logic [WORD_W-1:0] wr_word;
  logic [WORD_W-1:0] rd_word;

  assign wr_word = {in_rel, in_sym, in_y};

  dm_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(wr_addr),
      .wr_data(wr_word),
      .rd_en  (1'b1),
      .rd_addr(rd_addr),
      .rd_data(rd_word)
  );

  assign out_y   = rd_word[Y_BITS-1:0];
  assign out_sym = rd_word[Y_BITS+:SYM_BITS];
  assign out_rel = rd_word[Y_BITS+SYM_BITS+:LANES];

  // ---------------------------------------------------------------------------
  // Valid
  // ---------------------------------------------------------------------------
  // The RAM keeps words from before rst_n, so validity travels in flops.
  logic [DELAY-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[DELAY-2:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[DELAY-1];

endmodule
