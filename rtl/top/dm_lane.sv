// =============================================================================
// dm_lane.sv : PAM4 receive lane top
// =============================================================================

module dm_lane
  import dm_pkg::*;
#(
    parameter int LANE_WIDTH  = LANE_WIDTH_DEFAULT,
    parameter int MLSE_STATES = dm_pkg::MLSE_STATES
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 presetn,
    input  logic [      LANE_WIDTH*SAMPLE_W-1:0] adc_sample,
    output logic [                     PI_W-1:0] pi_code,
    output logic [            SLICES*TRIM_W-1:0] skew_trim,
    input  logic                                 psel,
    input  logic                                 penable,
    input  logic                                 pwrite,
    input  logic [               APB_ADDR_W-1:0] paddr,
    input  logic [               APB_DATA_W-1:0] pwdata,
    input  logic [               APB_STRB_W-1:0] pstrb,
    input  logic [                          2:0] pprot,
    output logic [               APB_DATA_W-1:0] prdata,
    output logic                                 pready,
    output logic                                 pslverr,
    output logic                                 m_axis_tvalid,
    input  logic                                 m_axis_tready,
    output logic [         SYM_W*LANE_WIDTH-1:0] m_axis_tdata,
    output logic [LANE_WIDTH+TUSER_STATUS_W-1:0] m_axis_tuser,
    output logic                                 irq
);

  localparam int LEVEL_TABLE_ENTRIES = mlse_entries(MLSE_STATES);

  if (MLSE_STATES != 4 && MLSE_STATES != MLSE_WIDE_STATES) begin : g_states_check
    $error("MLSE_STATES must be 4 or 8");
  end

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  dm_sample_if #(.LANES(LANE_WIDTH)) raw ();
  dm_sample_if #(.LANES(LANE_WIDTH)) ingress_out ();
  dm_ffe_if #(.LANES(LANE_WIDTH)) ffe_out ();
  dm_decision_if #(.LANES(LANE_WIDTH)) early_tap ();
  dm_decision_if #(.LANES(LANE_WIDTH)) mlse_out ();
  dm_decision_if #(.LANES(LANE_WIDTH)) late_tap ();
  dm_beat_if #(.LANES(LANE_WIDTH)) beat ();
  dm_csr_if csr ();
  dm_coef_host_if coef_host ();
  dm_coef_if coef_loops ();
  dm_phase_if phase ();
  dm_cal_if cal ();
  dm_level_host_if #(.ENTRIES(LEVEL_TABLE_ENTRIES)) level_host ();
  dm_level_if #(.ENTRIES(LEVEL_TABLE_ENTRIES)) level ();
  dm_seq_if seq ();
  dm_target_if target ();
  dm_loop_csr_if loop_csr ();
  dm_tical_csr_if tical_csr ();
  dm_monitor_csr_if monitor_csr ();

  // MLSE merge events for the monitor
  localparam int MERGE_W = $clog2(LANE_WIDTH / MLSE_BLOCK + 1);

  logic [MERGE_W-1:0] mlse_merges;

  // ---------------------------------------------------------------------------
  // ADC port
  // ---------------------------------------------------------------------------
  assign raw.valid  = rst_n;
  assign raw.sample = adc_sample;

  // ---------------------------------------------------------------------------
  // Data path
  // ---------------------------------------------------------------------------
  dm_ingress #(
      .LANES(LANE_WIDTH)
  ) u_ingress (
      .clk  (clk),
      .rst_n(rst_n),
      .raw  (raw),
      .out  (ingress_out),
      .csr  (csr),
      .cal  (cal)
  );

  dm_ffe #(
      .LANES(LANE_WIDTH)
  ) u_ffe (
      .clk    (clk),
      .rst_n  (rst_n),
      .presetn(presetn),
      .samples(ingress_out),
      .ffe_out(ffe_out),
      .host   (coef_host),
      .loops  (coef_loops)
  );

  dm_mlse #(
      .LANES (LANE_WIDTH),
      .STATES(MLSE_STATES)
  ) u_mlse (
      .clk     (clk),
      .rst_n   (rst_n),
      .ffe_in  (ffe_out),
      .level   (level),
      .csr     (csr),
      .mlse_out(mlse_out),
      .merges  (mlse_merges)
  );

  dm_slicer #(
      .LANES(LANE_WIDTH)
  ) u_slicer (
      .clk      (clk),
      .rst_n    (rst_n),
      .ffe_in   (ffe_out),
      .csr      (csr),
      .target   (target),
      .mlse_in  (mlse_out),
      .early_tap(early_tap),
      .late_tap (late_tap)
  );

  dm_decoder #(
      .LANES(LANE_WIDTH)
  ) u_decoder (
      .clk     (clk),
      .rst_n   (rst_n),
      .late_tap(late_tap),
      .csr     (csr),
      .beat    (beat)
  );

  dm_stream_out #(
      .LANES(LANE_WIDTH)
  ) u_stream_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat         (beat),
      .csr          (csr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser)
  );

  // ---------------------------------------------------------------------------
  // Loops
  // ---------------------------------------------------------------------------
  dm_cdr #(
      .LANES (LANE_WIDTH),
      .STATES(MLSE_STATES)
  ) u_cdr (
      .clk      (clk),
      .rst_n    (rst_n),
      .presetn  (presetn),
      .early_tap(early_tap),
      .late_tap (late_tap),
      .target   (target),
      .levels   (level),
      .seq      (seq),
      .loop_csr (loop_csr),
      .phase    (phase)
  );

  dm_adapt #(
      .LANES (LANE_WIDTH),
      .STATES(MLSE_STATES)
  ) u_adapt (
      .clk     (clk),
      .rst_n   (rst_n),
      .samples (ingress_out),
      .late_tap(late_tap),
      .coef    (coef_loops),
      .seq     (seq),
      .loop_csr(loop_csr),
      .target  (target)
  );

  dm_seq #(
      .LANES (LANE_WIDTH),
      .STATES(MLSE_STATES)
  ) u_seq (
      .clk      (clk),
      .rst_n    (rst_n),
      .early_tap(early_tap),
      .late_tap (late_tap),
      .csr      (csr),
      .loop_csr (loop_csr),
      .target   (target),
      .coef     (coef_loops),
      .level    (level_host),
      .phase    (phase),
      .seq      (seq)
  );

  // ---------------------------------------------------------------------------
  // Level estimator
  // ---------------------------------------------------------------------------
  // The table learns whatever LEVEL_CTRL.FREEZE says while alpha adapts, since
  // a frozen table cannot follow a moving target.
  logic level_follow;

  assign level_follow = seq.active && seq.mlse_mode && loop_csr.adapt_cfg.alpha_en;

  dm_level_est #(
      .LANES (LANE_WIDTH),
      .STATES(MLSE_STATES)
  ) u_level_est (
      .clk     (clk),
      .rst_n   (rst_n),
      .presetn (presetn),
      .follow  (level_follow),
      .acquire (target.acquire),
      .late_tap(late_tap),
      .host    (level_host),
      .level   (level)
  );

  // ---------------------------------------------------------------------------
  // TI-ADC calibration
  // ---------------------------------------------------------------------------
  dm_tical #(
      .LANES(LANE_WIDTH)
  ) u_tical (
      .clk    (clk),
      .rst_n  (rst_n),
      .samples(ingress_out),
      .los    (csr.los),
      .csr    (tical_csr),
      .cal    (cal)
  );

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  logic                             los_q;
  logic                             los_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      los_q <= 1'b1;
    end else begin
      los_q <= csr.los;
    end
  end

  assign los_event = csr.los & ~los_q;

  dm_monitor #(
      .LANES (LANE_WIDTH),
      .STATES(MLSE_STATES)
  ) u_monitor (
      .clk        (clk),
      .rst_n      (rst_n),
      .early_tap  (early_tap),
      .late_tap   (late_tap),
      .target     (target),
      .merges     (mlse_merges),
      .relock     (loop_csr.seq_relock),
      .los_event  (los_event),
      .csr        (monitor_csr)
  );

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------
  dm_regs #(
      .STATES(MLSE_STATES)
  ) u_regs (
      .clk        (clk),
      .presetn    (presetn),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .csr        (csr),
      .coef_host  (coef_host),
      .phase      (phase),
      .cal        (cal),
      .tical_csr  (tical_csr),
      .monitor_csr(monitor_csr),
      .level_host (level_host),
      .loop_csr   (loop_csr),
      .seq        (seq),
      .target     (target),
      .pi_code    (pi_code),
      .skew_trim  (skew_trim),
      .irq        (irq)
  );

endmodule
