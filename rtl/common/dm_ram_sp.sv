// =============================================================================
// dm_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module dm_ram_sp #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  // A read is en with wr_en low, its word appears in the next cycle. Read data
  // holds through idle and write cycles.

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
    // Tiling of fakeram7_256x32
    // -------------------------------------------------------------------------
    localparam int TILE_W = 32;
    localparam int TILE_D = 256;
    localparam int TILE_A = 8;
    localparam int COLUMNS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
    localparam int PADDED_W = COLUMNS * TILE_W;

    logic [PADDED_W-1:0]               wr_word;
    logic [    ROWS-1:0][PADDED_W-1:0] rd_word;
    logic [   ROW_W-1:0]               row;
    logic [   ROW_W-1:0]               rd_row_q;
    logic [  TILE_A-1:0]               tile_addr;

    assign wr_word = PADDED_W'(wr_data);

    if (ROWS > 1) begin : g_rows
      assign row       = ROW_W'(addr >> TILE_A);
      assign tile_addr = addr[TILE_A-1:0];
    end else begin : g_one_row
      assign row       = '0;
      assign tile_addr = TILE_A'(addr);
    end

    // Row of the word on rd_out
    always_ff @(posedge clk) begin
      if (en && !wr_en) begin
        rd_row_q <= row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_256x32 u_tile (
            .clk    (clk),
            .ce_in  (en && row == ROW_W'(r)),
            .we_in  (wr_en),
            .addr_in(tile_addr),
            .wd_in  (wr_word[column*TILE_W+:TILE_W]),
            .rd_out (rd_word[r][column*TILE_W+:TILE_W])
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
      if (en) begin
        if (wr_en) begin
          memory[addr] <= wr_data;
        end else begin
          rd_data <= memory[addr];
        end
      end
    end
  end

endmodule
