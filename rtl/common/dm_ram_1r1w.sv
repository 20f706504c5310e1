// =============================================================================
// dm_ram_1r1w.sv : one-write one-read RAM wrapper
// =============================================================================

module dm_ram_1r1w #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // A read of the address written in the same cycle returns an undefined
  // word, as the macros leave it unspecified. A user that makes such a read
  // must forward the written word itself. Read data holds while rd_en is low.

  localparam int FLOP_LIMIT_BITS = 4096;

`ifdef DM_ASAP7_MACROS
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
  localparam bit USE_MACRO = MACRO_BUILD && WIDTH * DEPTH > FLOP_LIMIT_BITS;

  if (USE_MACRO) begin : g_macro
`ifdef DM_ASAP7_MACROS
    // -------------------------------------------------------------------------
    // Tiling of fakeregfile_64x64
    // -------------------------------------------------------------------------
    localparam int TILE_W = 64;
    localparam int TILE_D = 64;
    localparam int TILE_A = 6;
    localparam int COLUMNS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * TILE_W;

    logic [PADDED_W-1:0]               wr_word;
    logic [    ROWS-1:0][PADDED_W-1:0] rd_word;
    logic [   ROW_W-1:0]               wr_row;
    logic [   ROW_W-1:0]               rd_row;
    logic [   ROW_W-1:0]               rd_row_q;
    logic [  TILE_A-1:0]               wr_tile_addr;
    logic [  TILE_A-1:0]               rd_tile_addr;

    assign wr_word = PADDED_W'(wr_data);

    if (ROWS > 1) begin : g_rows
      assign wr_row       = ROW_W'(wr_addr >> TILE_A);
      assign rd_row       = ROW_W'(rd_addr >> TILE_A);
      assign wr_tile_addr = wr_addr[TILE_A-1:0];
      assign rd_tile_addr = rd_addr[TILE_A-1:0];
    end else begin : g_one_row
      assign wr_row       = '0;
      assign rd_row       = '0;
      assign wr_tile_addr = TILE_A'(wr_addr);
      assign rd_tile_addr = TILE_A'(rd_addr);
    end

    // Row of the word on rdata_out
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_64x64 u_tile (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (rd_en && rd_row == ROW_W'(row)),
            .raddr_in (rd_tile_addr),
            .rdata_out(rd_word[row][column*TILE_W+:TILE_W]),
            .wen_in   (wr_en && wr_row == ROW_W'(row)),
            .waddr_in (wr_tile_addr),
            .wdata_in (wr_word[column*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}})
        );
      end
    end

    assign rd_data = rd_word[rd_row_q][WIDTH-1:0];

    if (PADDED_W > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^rd_word[0][PADDED_W-1:WIDTH];
    end
`endif
  end else begin : g_flops
    // -------------------------------------------------------------------------
    // Behavioural array
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        memory[wr_addr] <= wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= memory[rd_addr];
      end
    end
  end

endmodule
