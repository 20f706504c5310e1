// =============================================================================
// dm_decoder.sv : precoding inverse, Gray decode and PRBS31 check
// =============================================================================

module dm_decoder
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input logic              clk,
    input logic              rst_n,
          dm_decision_if.snk late_tap,
          dm_csr_if.decoder  csr,
          dm_beat_if.src     beat
);

  // ---------------------------------------------------------------------------
  // Settings pipeline
  // ---------------------------------------------------------------------------
  // The first stage handles a vector one cycle after the path select. Every
  // stage loads the current setting during rst_n.
  localparam int CFG_DELAY = INGRESS_LATENCY + FFE_LATENCY + MLSE_LATENCY + PATH_LATENCY + 1;

  decoder_cfg_t [CFG_DELAY-1:0] cfg_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < CFG_DELAY; s++) begin
        cfg_pipe[s] <= csr.decoder_cfg;
      end
    end else begin
      cfg_pipe[0] <= csr.decoder_cfg;
      for (int s = 1; s < CFG_DELAY; s++) begin
        cfg_pipe[s] <= cfg_pipe[s-1];
      end
    end
  end

  decoder_cfg_t cfg;
  assign cfg = cfg_pipe[CFG_DELAY-1];

  // ---------------------------------------------------------------------------
  // Precoding inverse
  // ---------------------------------------------------------------------------
  sym_t carry_sym;
  logic carry_rel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_sym <= SYM_M3;
      carry_rel <= 1'b1;
    end else if (late_tap.valid) begin
      carry_sym <= late_tap.sym[LANES-1];
      carry_rel <= late_tap.rel[LANES-1];
    end
  end

  logic [LANES-1:0][SYM_W-1:0] prev_sym;
  logic [LANES-1:0]            prev_rel;
  logic [LANES-1:0][SYM_W-1:0] level;
  logic [LANES-1:0]            flag;

  assign prev_sym = {late_tap.sym[LANES-2:0], carry_sym};
  assign prev_rel = {late_tap.rel[LANES-2:0], carry_rel};

  for (genvar p = 0; p < LANES; p++) begin : g_precode
    assign level[p] = cfg.precode_en ? late_tap.sym[p] + prev_sym[p] : late_tap.sym[p];
    assign flag[p]  = late_tap.rel[p] && (prev_rel[p] || !cfg.precode_en);
  end

  logic                               valid_1;
  logic                               mlse_1;
  logic [       LANES-1:0][SYM_W-1:0] level_1;
  logic [       LANES-1:0]            flag_1;
  logic                               prbs_en_1;
  logic [PRBS_BURST_W-1:0]            burst_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1   <= 1'b0;
      mlse_1    <= 1'b0;
      level_1   <= '0;
      flag_1    <= '0;
      prbs_en_1 <= 1'b0;
      burst_1   <= '0;
    end else begin
      valid_1   <= late_tap.valid;
      mlse_1    <= late_tap.mlse;
      level_1   <= level;
      flag_1    <= flag;
      prbs_en_1 <= cfg.prbs_en;
      burst_1   <= cfg.burst;
    end
  end

  // ---------------------------------------------------------------------------
  // Gray decode
  // ---------------------------------------------------------------------------
  logic [2*LANES-1:0] bits;

  for (genvar p = 0; p < LANES; p++) begin : g_gray
    assign bits[2*p+1] = level_1[p][1];
    assign bits[2*p]   = level_1[p][1] ^ level_1[p][0];
  end

  logic                    prbs_en_2;
  logic [PRBS_BURST_W-1:0] burst_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat.valid <= 1'b0;
      beat.mlse  <= 1'b0;
      beat.data  <= '0;
      beat.rel   <= '0;
      prbs_en_2  <= 1'b0;
      burst_2    <= '0;
    end else begin
      beat.valid <= valid_1;
      beat.mlse  <= mlse_1;
      beat.data  <= bits;
      beat.rel   <= flag_1;
      prbs_en_2  <= prbs_en_1;
      burst_2    <= burst_1;
    end
  end

  // ---------------------------------------------------------------------------
  // PRBS31 checker
  // ---------------------------------------------------------------------------
  dm_prbs31_check #(
      .BITS(2 * LANES)
  ) u_prbs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat.valid),
      .in_data  (beat.data),
      .in_enable(prbs_en_2),
      .in_burst (burst_2),
      .clear    (csr.prbs_clear),
      .locked   (csr.prbs_locked),
      .errors   (csr.prbs_errors),
      .beats    (csr.prbs_beats)
  );

endmodule
