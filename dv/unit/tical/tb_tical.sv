// =============================================================================
// tb_tical.sv : calibration unit in a closed loop with the channel
// =============================================================================
module tb_tical #(
    parameter int LANES = 64
);

  import dm_pkg::*;
  import dm_tical_pkg::*;

  localparam int HALF_PERIOD = 1;
  localparam int CYCLE_LIMIT = 8_000_000;
  localparam int SETTINGS = 12;

  // ---------------------------------------------------------------------------
  // Reference, channel and scenario over DPI
  // ---------------------------------------------------------------------------
  import "DPI-C" function int tical_dpi_init(
    input int seed,
    input int lanes
  );

  import "DPI-C" function int tical_dpi_cycle(
    input  bit                       in_valid,
    input  bit [ LANES*SAMPLE_W-1:0] in_sample,
    input  bit                       los,
    input  bit                       cal_enable,
    input  bit [SLICES*OFFSET_W-1:0] cal_offset,
    input  bit [  SLICES*GAIN_W-1:0] cal_gain,
    input  bit [  SLICES*TRIM_W-1:0] cal_trim,
    input  bit [         SLICES-1:0] saturated,
    input  int                       level,
    input  int                       updates,
    input  bit [  SLICES*TRIM_W-1:0] trim_port,
    output bit                       rst_n,
    output bit                       valid,
    output bit [ LANES*SAMPLE_W-1:0] sample,
    output int                       cfg       [SETTINGS],
    output bit [         SLICES-1:0] manual,
    output bit [SLICES*OFFSET_W-1:0] offset,
    output bit [  SLICES*GAIN_W-1:0] gain,
    output bit [  SLICES*TRIM_W-1:0] trim
  );

  import "DPI-C" function string tical_dpi_message();

  // ---------------------------------------------------------------------------
  // Ingress and calibration unit
  // ---------------------------------------------------------------------------
  logic clk = 1'b1;
  logic rst_n = 1'b0;

  dm_sample_if #(.LANES(LANES)) raw ();
  dm_sample_if #(.LANES(LANES)) corrected ();
  dm_csr_if csr ();
  dm_cal_if cal ();
  dm_tical_csr_if tical_csr ();

  dm_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .clk  (clk),
      .rst_n(rst_n),
      .raw  (raw),
      .out  (corrected),
      .csr  (csr),
      .cal  (cal)
  );

  dm_tical #(
      .LANES(LANES)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .samples(corrected),
      .los    (csr.los),
      .csr    (tical_csr),
      .cal    (cal)
  );

  always #(HALF_PERIOD) clk = ~clk;

  // Host ingress settings stay at unity, so every correction comes from the unit
  initial begin
    csr.ingress_cfg.align     = '0;
    csr.ingress_cfg.offset    = '0;
    csr.ingress_cfg.gain      = {SLICES{GAIN_W'(GAIN_UNITY)}};
    csr.los_cfg.low           = LOS_LEVEL_W'(4);
    csr.los_cfg.high          = LOS_LEVEL_W'(8);
    csr.los_cfg.win_log2      = LOS_WIN_W'(4);
    csr.los_cfg.assert_count  = LOS_COUNT_W'(2);
    csr.los_cfg.release_count = LOS_COUNT_W'(2);
  end

  // Trim port register of the register file, host trims at 0
  logic [SLICES-1:0][TRIM_W-1:0] skew_trim;

  always_ff @(posedge clk) begin
    skew_trim <= cal.enable ? cal.trim : '0;
  end

  // ---------------------------------------------------------------------------
  // Drive and compare, once per cycle between clock edges
  // ---------------------------------------------------------------------------
  int                       seed = 1;
  int                       cycle = 0;
  int                       status;

  bit                       d_rst_n;
  bit                       d_valid;
  bit [ LANES*SAMPLE_W-1:0] d_sample;
  int                       d_cfg     [SETTINGS];
  bit [         SLICES-1:0] d_manual;
  bit [SLICES*OFFSET_W-1:0] d_offset;
  bit [  SLICES*GAIN_W-1:0] d_gain;
  bit [  SLICES*TRIM_W-1:0] d_trim;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    if (tical_dpi_init(seed, LANES) != 0) $fatal(1, "reference init failed");
    $display("tb_tical: seed %0d, %0d lanes", seed, LANES);
  end

  always @(negedge clk) begin
    status = tical_dpi_cycle(
      corrected.valid,
      corrected.sample,
      csr.los,
      cal.enable,
      cal.offset,
      cal.gain,
      cal.trim,
      tical_csr.saturated,
      int'(tical_csr.level),
      int'(tical_csr.updates),
      skew_trim,
      d_rst_n,
      d_valid,
      d_sample,
      d_cfg,
      d_manual,
      d_offset,
      d_gain,
      d_trim
    );
    if (status < 0) begin
      $display("TEST FAILED");
      $fatal(1, "tb_tical: %s", tical_dpi_message());
    end
    if (status > 0) begin
      $display("TEST PASSED");
      $finish;
    end

    rst_n                     <= d_rst_n;
    raw.valid                 <= d_valid;
    raw.sample                <= d_sample;
    tical_csr.cfg.enable      <= d_cfg[0][0];
    tical_csr.cfg.freeze      <= d_cfg[1][0];
    tical_csr.cfg.offset_en   <= d_cfg[2][0];
    tical_csr.cfg.gain_en     <= d_cfg[3][0];
    tical_csr.cfg.skew_en     <= d_cfg[4][0];
    tical_csr.cfg.decided     <= d_cfg[5][0];
    tical_csr.cfg.win_log2    <= d_cfg[6][TICAL_WIN_W-1:0];
    tical_csr.cfg.offset_step <= d_cfg[7][TICAL_STEP_W-1:0];
    tical_csr.cfg.gain_step   <= d_cfg[8][TICAL_STEP_W-1:0];
    tical_csr.cfg.trim_step   <= d_cfg[9][TICAL_STEP_W-1:0];
    tical_csr.cfg.sat_level   <= d_cfg[10][SAMPLE_W-1:0];
    tical_csr.cfg.sat_count   <= d_cfg[11][TICAL_COUNT_W-1:0];
    tical_csr.manual          <= d_manual;
    tical_csr.offset          <= d_offset;
    tical_csr.gain            <= d_gain;
    tical_csr.trim            <= d_trim;
    cycle                     <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  initial begin
    #(2 * HALF_PERIOD);
    repeat (CYCLE_LIMIT) #(2 * HALF_PERIOD);
    $fatal(1, "tb_tical watchdog: no result after %0d cycles", cycle);
  end

endmodule
