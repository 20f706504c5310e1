// =============================================================================
// tb_mlse8.sv : eight-state MLSE unit testbench
// =============================================================================
module tb_mlse8 #(
    parameter int LANES = 64
);

  import dm_pkg::*;

  localparam int HALF_PERIOD = 1;
  localparam int LANE_CYCLES = 2_560_000;  // cycles times lanes of a default run
  localparam int TABLE_W = MLSE_WIDE_ENTRIES * Y_W;

  // ---------------------------------------------------------------------------
  // Reference and stimulus over DPI
  // ---------------------------------------------------------------------------
  import "DPI-C" function int mlse8_dpi_init(
    input int seed,
    input int lanes,
    input int cycles
  );

  import "DPI-C" function int mlse8_dpi_cycle(
    input  bit                   out_valid,
    input  bit                   out_mlse,
    input  bit [  LANES*Y_W-1:0] out_y,
    input  bit [LANES*SYM_W-1:0] out_sym,
    input  bit [      LANES-1:0] out_rel,
    input  int                   merges,
    input  int                   vectors,
    output bit                   rst_n,
    output bit                   valid,
    output bit [  LANES*Y_W-1:0] y,
    output bit [    TABLE_W-1:0] table_y,
    output int                   margin,
    output int                   shift,
    output bit                   enable,
    output bit                   clear
  );

  import "DPI-C" function string mlse8_dpi_message();

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b1;
  logic rst_n;

  dm_ffe_if #(.LANES(LANES)) ffe_in ();
  dm_level_if #(.ENTRIES(MLSE_WIDE_ENTRIES)) level ();
  dm_csr_if csr ();
  dm_decision_if #(.LANES(LANES)) mlse_out ();

  logic [$clog2(LANES / MLSE_BLOCK + 1)-1:0] merge_count;

  dm_mlse #(
      .LANES (LANES),
      .STATES(MLSE_WIDE_STATES)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ffe_in  (ffe_in),
      .level   (level),
      .csr     (csr),
      .mlse_out(mlse_out),
      .merges  (merge_count)
  );

  always #(HALF_PERIOD) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Drive and compare, once per cycle between clock edges
  // ---------------------------------------------------------------------------
  int                 cycles = LANE_CYCLES / LANES;
  int                 seed = 1;
  int                 cycle = 0;
  int                 status;

  bit                 d_rst_n;
  bit                 d_valid;
  bit [LANES*Y_W-1:0] d_y;
  bit [  TABLE_W-1:0] d_table;
  int                 d_margin;
  int                 d_shift;
  bit                 d_enable;
  bit                 d_clear;

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    if (mlse8_dpi_init(seed, LANES, cycles) != 0) begin
      $display("TEST FAILED");
      $fatal(1, "tb_mlse8: %s", mlse8_dpi_message());
    end
    $display("tb_mlse8: seed %0d, %0d cycles, %0d lanes", seed, cycles, LANES);
  end

  always @(negedge clk) begin
    status = mlse8_dpi_cycle(
      mlse_out.valid,
      mlse_out.mlse,
      mlse_out.y,
      mlse_out.sym,
      mlse_out.rel,
      int'(csr.mlse_merges),
      int'(csr.mlse_vectors),
      d_rst_n,
      d_valid,
      d_y,
      d_table,
      d_margin,
      d_shift,
      d_enable,
      d_clear
    );
    if (status < 0) begin
      $display("TEST FAILED");
      $fatal(1, "tb_mlse8: %s", mlse8_dpi_message());
    end
    if (status > 0) begin
      $display("TEST PASSED");
      $finish;
    end

    rst_n                 <= d_rst_n;
    ffe_in.valid          <= d_valid;
    ffe_in.y              <= d_y;
    level.table_y         <= d_table;
    csr.mlse_cfg.margin   <= d_margin[MLSE_MARGIN_W-1:0];
    csr.mlse_cfg.bm_shift <= d_shift[MLSE_SHIFT_W-1:0];
    csr.mlse_en           <= d_enable;
    csr.mlse_clear        <= d_clear;
    cycle                 <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    #(2 * HALF_PERIOD);
    repeat (cycles + 200) #(2 * HALF_PERIOD);
    $fatal(1, "tb_mlse8 watchdog: simulation time ran out at cycle %0d", cycle);
  end

endmodule
