// =============================================================================
// tb_ffe.sv : FFE unit testbench against the bit-true model
// =============================================================================
module tb_ffe;

  import dm_pkg::*;

  parameter int LANES = LANE_WIDTH_DEFAULT;
  localparam int SET_W = $bits(coef_set_t);
  localparam int HALF_PERIOD = 1;

  // ---------------------------------------------------------------------------
  // Model and stimulus over DPI
  // ---------------------------------------------------------------------------
  import "DPI-C" function int ffe_dpi_init(
    input int seed,
    input int lanes,
    input int cycles,
    input int options
  );

  import "DPI-C" function int ffe_dpi_cycle(
    input  bit                      out_valid,
    input  bit [     LANES*Y_W-1:0] out_y,
    input  bit                      owner,
    input  bit                      pending,
    input  bit [         SET_W-1:0] active,
    input  bit [         SET_W-1:0] shadow,
    input  bit [         SET_W-1:0] staging,
    input  bit [         SET_W-1:0] preset,
    input  int                      last_src,
    input  int                      commit_count,
    output bit                      rst_n,
    output bit                      presetn,
    output bit                      s_valid,
    output bit [LANES*SAMPLE_W-1:0] s_sample,
    output bit                      wr_shadow,
    output bit                      wr_staging,
    output int                      wr_index,
    output int                      wr_data,
    output bit                      commit,
    output bit                      publish,
    output bit                      owner_wr,
    output bit                      owner_req,
    output bit                      adapt_wr,
    output int                      adapt_index,
    output int                      adapt_data,
    output bit                      adapt_commit,
    output bit                      adapt_enable,
    output bit                      seq_preset,
    output bit                      seq_shadow,
    output int                      publish_index,
    output int                      preset_sel,
    output int                      seq_index,
    output bit                      seq_hold
  );

  import "DPI-C" function string ffe_dpi_message();

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b1;
  logic rst_n;
  logic presetn;

  dm_sample_if #(.LANES(LANES)) samples ();
  dm_ffe_if #(.LANES(LANES)) ffe_out ();
  dm_coef_host_if host ();
  dm_coef_if loops ();

  dm_ffe #(
      .LANES(LANES)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .presetn(presetn),
      .samples(samples),
      .ffe_out(ffe_out),
      .host   (host),
      .loops  (loops)
  );

  always #(HALF_PERIOD) clk = ~clk;

  // ---------------------------------------------------------------------------
  // Drive and compare, once per cycle between clock edges
  // ---------------------------------------------------------------------------
  int                      cycles = 20000;
  int                      seed = 1;
  int                      options = 0;
  int                      cycle = 0;
  int                      status;

  bit                      d_rst_n;
  bit                      d_presetn;
  bit                      d_valid;
  bit [LANES*SAMPLE_W-1:0] d_sample;
  bit                      d_wr_shadow;
  bit                      d_wr_staging;
  int                      d_wr_index;
  int                      d_wr_data;
  bit                      d_commit;
  bit                      d_publish;
  bit                      d_owner_wr;
  bit                      d_owner_req;
  bit                      d_adapt_wr;
  int                      d_adapt_index;
  int                      d_adapt_data;
  bit                      d_adapt_commit;
  bit                      d_adapt_enable;
  bit                      d_seq_preset;
  bit                      d_seq_shadow;
  int                      d_publish_index;
  int                      d_preset_sel;
  int                      d_seq_index;
  bit                      d_seq_hold;

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    // model options, see dm_bt.h
    void'($value$plusargs("options=%d", options));
    if (ffe_dpi_init(seed, LANES, cycles, options) != 0) $fatal(1, "model init failed");
    $display("tb_ffe: seed %0d, %0d cycles, options %0d", seed, cycles, options);
  end

  always @(negedge clk) begin
    status = ffe_dpi_cycle(
      ffe_out.valid,
      ffe_out.y,
      host.owner == OWNER_ADAPT,
      host.pending,
      host.active,
      host.shadow,
      host.staging,
      host.preset,
      int'(host.last_src),
      int'(host.commit_count),
      d_rst_n,
      d_presetn,
      d_valid,
      d_sample,
      d_wr_shadow,
      d_wr_staging,
      d_wr_index,
      d_wr_data,
      d_commit,
      d_publish,
      d_owner_wr,
      d_owner_req,
      d_adapt_wr,
      d_adapt_index,
      d_adapt_data,
      d_adapt_commit,
      d_adapt_enable,
      d_seq_preset,
      d_seq_shadow,
      d_publish_index,
      d_preset_sel,
      d_seq_index,
      d_seq_hold
    );
    if (status < 0) $fatal(1, "tb_ffe mismatch: %s", ffe_dpi_message());
    if (status > 0) begin
      $display("TEST PASSED");
      $finish;
    end

    rst_n              <= d_rst_n;
    presetn            <= d_presetn;
    samples.valid      <= d_valid;
    samples.sample     <= d_sample;
    host.wr_shadow     <= d_wr_shadow;
    host.wr_staging    <= d_wr_staging;
    host.wr_index      <= d_wr_index[CURSOR_W:0];
    host.wr_data       <= d_wr_data[COEF_W-1:0];
    host.commit        <= d_commit;
    host.publish       <= d_publish;
    host.owner_wr      <= d_owner_wr;
    host.owner_req     <= d_owner_req ? OWNER_ADAPT : OWNER_HOST;
    loops.adapt_wr     <= d_adapt_wr;
    loops.adapt_index  <= d_adapt_index[CURSOR_W:0];
    loops.adapt_data   <= d_adapt_data[COEF_W-1:0];
    loops.adapt_commit <= d_adapt_commit;
    loops.adapt_enable <= d_adapt_enable;
    loops.seq_preset   <= d_seq_preset;
    loops.seq_shadow   <= d_seq_shadow;
    loops.seq_index    <= d_seq_index[PRESET_INDEX_W-1:0];
    loops.seq_hold     <= d_seq_hold;
    host.publish_index <= d_publish_index[PRESET_INDEX_W-1:0];
    host.preset_sel    <= d_preset_sel[PRESET_INDEX_W-1:0];
    cycle              <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (cycle > cycles + 100) $fatal(1, "tb_ffe watchdog: no end after %0d cycles", cycle);
  end

  initial begin
    #(2 * HALF_PERIOD);
    repeat (cycles + 200) #(2 * HALF_PERIOD);
    $fatal(1, "tb_ffe watchdog: simulation time ran out at cycle %0d", cycle);
  end

endmodule
