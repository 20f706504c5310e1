// =============================================================================
// dm_regs.sv : lane register file on APB4
// =============================================================================

module dm_regs
  import dm_pkg::*;
  import dm_regs_pkg::*;
#(
    parameter int STATES = MLSE_STATES
) (
    input  logic                                               clk,
    input  logic                                               presetn,
    input  logic                                               rst_n,
    input  logic                                               psel,
    input  logic                                               penable,
    input  logic                                               pwrite,
    input  logic                  [APB_ADDR_W-1:0]             paddr,
    input  logic                  [APB_DATA_W-1:0]             pwdata,
    input  logic                  [APB_STRB_W-1:0]             pstrb,
    input  logic                  [           2:0]             pprot,
    output logic                  [APB_DATA_W-1:0]             prdata,
    output logic                                               pready,
    output logic                                               pslverr,
           dm_csr_if.regs                                      csr,
           dm_coef_host_if.regs                                coef_host,
           dm_phase_if.unit                                    phase,
           dm_cal_if.unit                                      cal,
           dm_tical_csr_if.regs                                tical_csr,
           dm_monitor_csr_if.regs                              monitor_csr,
           dm_level_host_if.regs                               level_host,
           dm_loop_csr_if.regs                                 loop_csr,
           dm_seq_if.unit                                      seq,
           dm_target_if.unit                                   target,
    output logic                  [      PI_W-1:0]             pi_code,
    output logic                  [    SLICES-1:0][TRIM_W-1:0] skew_trim,
    output logic                                               irq
);

  // ---------------------------------------------------------------------------
  // Local types
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic lane_en;
    logic out_en;
    logic prbs_en;
    logic host_lock;
    logic coef_owner;
  } ctrl_t;

  typedef struct packed {
    logic precode_en;
    logic path_mlse;
    logic thr_derived;
  } dp_ctrl_t;

  localparam ingress_cfg_t INGRESS_RESET = '{
      align: '0,
      offset: {SLICES{OFFSET_RESET}},
      gain: {SLICES{GAIN_RESET}}
  };

  localparam slicer_cfg_t SLICER_RESET = '{
      derived: 1'b0,
      follow: FOLLOW_RESET,
      thr_lo: THR_LO_RESET,
      thr_mid: THR_MID_RESET,
      thr_hi: THR_HI_RESET,
      scale: SCALE_RESET,
      margin: MARGIN_RESET
  };

  localparam mlse_cfg_t MLSE_RESET = '{margin: MLSE_MARGIN_RESET, bm_shift: MLSE_SHIFT_RESET};

  localparam int LEVEL_ENTRIES_BUILT = mlse_entries(STATES);
  localparam int LEVEL_ENTRY_W = $clog2(LEVEL_ENTRIES_BUILT);

  localparam los_cfg_t LOS_RESET = '{
      low: LOS_LOW_RESET,
      high: LOS_HIGH_RESET,
      win_log2: LOS_WIN_RESET,
      assert_count: LOS_ASSERT_RESET,
      release_count: LOS_RELEASE_RESET
  };

  // pprot carries no meaning for this slave
  logic unused_pprot;
  assign unused_pprot = ^pprot;

  // ---------------------------------------------------------------------------
  // APB front end
  // ---------------------------------------------------------------------------
  reg_sel_t                          select;
  // Read-only registers never get a write strobe
  /* verilator lint_off UNUSEDSIGNAL */
  reg_sel_t                          write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [           SLICE_W-1:0] index;
  logic     [LEVEL_WIDE_INDEX_W-1:0] entry;
  logic     [        APB_DATA_W-1:0] write_mask;
  logic                              refused;

  ctrl_t                             ctrl_q;

  dm_regs_apb u_apb (
      .clk           (clk),
      .presetn       (presetn),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .owner_adapt   (coef_host.owner == OWNER_ADAPT),
      .commit_pending(coef_host.pending),
      .seq_hold      (loop_csr.seq_hold),
      .lane_reset    (!rst_n),
      .owner_written (ctrl_q.coef_owner),
      .pready        (pready),
      .pslverr       (pslverr),
      .select        (select),
      .index         (index),
      .entry         (entry),
      .write         (write),
      .write_mask    (write_mask),
      .refused       (refused)
  );

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  dp_ctrl_t                                    dp_ctrl_q;
  logic         [         Y_W-1:0]             thr_lo_q;
  logic         [         Y_W-1:0]             thr_mid_q;
  logic         [         Y_W-1:0]             thr_hi_q;
  logic         [     SCALE_W-1:0]             scale_q;
  logic         [    MARGIN_W-1:0]             margin_q;
  logic                                        follow_q;
  ingress_cfg_t                                ingress_q;
  los_cfg_t                                    los_cfg_q;
  logic         [PRBS_BURST_W-1:0]             burst_q;
  logic         [        PI_W-1:0]             pi_manual_q;
  logic         [      SLICES-1:0][TRIM_W-1:0] trim_q;
  logic                                        mlse_en_q;
  mlse_cfg_t                                   mlse_cfg_q;
  logic                                        level_freeze_q;
  logic         [LEVEL_STEP_W-1:0]             level_step_q;
  logic         [     SCALE_W-1:0]             level_scale_q;
  logic         [     ALPHA_W-1:0]             level_alpha_q;
  logic         [      BETA_W-1:0]             level_beta;
  logic                                        level_present;
  logic         [ LEVEL_ACC_W-1:0]             level_entry;
  logic                                        level_write;

  // Active copies of the shadowed fields
  logic                                        precode_active_q;
  logic                                        path_active_q;
  slicer_cfg_t                                 slicer_active_q;
  ingress_cfg_t                                ingress_active_q;
  mlse_cfg_t                                   mlse_active_q;

  logic         [       IRQ_W-1:0]             irq_status;
  logic         [       IRQ_W-1:0]             irq_enable;
  logic                                        link_locked;

  assign link_locked = seq.active ? seq.locked : ctrl_q.lane_en & ctrl_q.host_lock;

  // The remaining sequencer controls go to the loops alone
  logic unused_seq;
  assign unused_seq = ^{
      seq.acq_start,
      seq.cdr_run,
      seq.cdr_late,
      seq.track_gains,
      seq.adapt_allow,
      seq.mlse_mode,
      seq.freq_preset,
      seq.freq_bin
  };

  // ---------------------------------------------------------------------------
  // Loop registers
  // ---------------------------------------------------------------------------
  logic [LOOP_REGS-1:0][APB_DATA_W-1:0] loop_word;

  dm_regs_loops #(
      .STATES(STATES)
  ) u_loops (
      .clk       (clk),
      .presetn   (presetn),
      .write     (write[LOOP_FIRST+:LOOP_REGS]),
      .pwdata    (pwdata),
      .write_mask(write_mask),
      .pi_manual (pi_manual_q),
      .seq_state (seq.state),
      .target    (target),
      .loop_csr  (loop_csr),
      .word      (loop_word)
  );

  // ---------------------------------------------------------------------------
  // Coefficient bank registers
  // ---------------------------------------------------------------------------
  logic [COEF_REGS-1:0][APB_DATA_W-1:0] coef_word;

  dm_regs_coef u_coef (
      .clk          (clk),
      .presetn      (presetn),
      .select       (select[COEF_FIRST+:COEF_REGS]),
      .write        (write[COEF_FIRST+:COEF_REGS]),
      .index        (index),
      .pwdata       (pwdata),
      .write_mask   (write_mask),
      .ctrl_write   (write[REG_CTRL]),
      .owner_written(ctrl_q.coef_owner),
      .coef_host    (coef_host),
      .word         (coef_word)
  );

  // ---------------------------------------------------------------------------
  // Calibration registers
  // ---------------------------------------------------------------------------
  logic [CAL_REGS-1:0][APB_DATA_W-1:0] cal_word;

  dm_regs_cal u_cal (
      .clk       (clk),
      .presetn   (presetn),
      .write     (write[CAL_FIRST+:CAL_REGS]),
      .index     (index),
      .pwdata    (pwdata),
      .write_mask(write_mask),
      .tical_csr (tical_csr),
      .cal       (cal),
      .word      (cal_word)
  );

  // ---------------------------------------------------------------------------
  // Monitor registers
  // ---------------------------------------------------------------------------
  // A read of HIST_DATA advances HIST_INDEX and is strobed like a write.
  logic [MON_REGS-1:0][APB_DATA_W-1:0] monitor_word;
  logic                                hist_read;

  assign hist_read = psel & penable & presetn & ~pwrite & select[REG_HIST_DATA];

  dm_regs_monitor u_monitor (
      .clk        (clk),
      .presetn    (presetn),
      .write      (write[MON_FIRST+:MON_REGS]),
      .data_read  (hist_read),
      .pwdata     (pwdata),
      .write_mask (write_mask),
      .monitor_csr(monitor_csr),
      .word       (monitor_word)
  );

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------
  logic [APB_DATA_W-1:0] word     [REG_COUNT];
  logic [APB_DATA_W-1:0] word_next[REG_COUNT];

  always_comb begin
    for (int r = 0; r < REG_COUNT; r++) begin
      word[r] = '0;
    end

    // Control and status
    word[REG_ID] = ID_VALUE;
    word[REG_CTRL][CTRL_LANE_EN] = ctrl_q.lane_en;
    word[REG_CTRL][CTRL_OUT_EN] = ctrl_q.out_en;
    word[REG_CTRL][CTRL_PRBS_EN] = ctrl_q.prbs_en;
    word[REG_CTRL][CTRL_HOST_LOCK] = ctrl_q.host_lock;
    word[REG_CTRL][CTRL_COEF_OWNER] = ctrl_q.coef_owner;
    word[REG_DP_CTRL][DP_PRECODE_EN] = dp_ctrl_q.precode_en;
    word[REG_DP_CTRL][DP_PATH_MLSE] = dp_ctrl_q.path_mlse;
    word[REG_DP_CTRL][DP_THR_DERIVED] = dp_ctrl_q.thr_derived;
    word[REG_STATUS][STATUS_LOS] = csr.los;
    word[REG_STATUS][STATUS_PRBS_LOCK] = csr.prbs_locked;
    word[REG_STATUS][STATUS_LOCKED] = link_locked;
    word[REG_STATUS][STATUS_PATH_MLSE] = csr.path_mlse;
    word[REG_STATUS][STATUS_OWNER] = coef_host.owner == OWNER_ADAPT;
    word[REG_STATUS][STATUS_COMMIT_PENDING] = coef_host.pending;
    word[REG_STATUS][STATUS_LANE_RESET] = !rst_n;
    word[REG_STATUS][STATUS_OUT_ACTIVE] = csr.out_active;
    word[REG_STATUS][STATUS_SEQ_BANK] = loop_csr.seq_hold;
    word[REG_IRQ_STATUS][IRQ_W-1:0] = irq_status;
    word[REG_IRQ_ENABLE][IRQ_W-1:0] = irq_enable;

    // Loss of signal
    word[REG_LOS_THRESH][LOS_LOW_LSB+:LOS_LEVEL_W] = los_cfg_q.low;
    word[REG_LOS_THRESH][LOS_HIGH_LSB+:LOS_LEVEL_W] = los_cfg_q.high;
    word[REG_LOS_TIME][LOS_WIN_LSB+:LOS_WIN_W] = los_cfg_q.win_log2;
    word[REG_LOS_TIME][LOS_ASSERT_LSB+:LOS_COUNT_W] = los_cfg_q.assert_count;
    word[REG_LOS_TIME][LOS_RELEASE_LSB+:LOS_COUNT_W] = los_cfg_q.release_count;

    // Slicer
    word[REG_SLICER_THR_LO] = APB_DATA_W'(signed'(thr_lo_q));
    word[REG_SLICER_THR_MID] = APB_DATA_W'(signed'(thr_mid_q));
    word[REG_SLICER_THR_HI] = APB_DATA_W'(signed'(thr_hi_q));
    word[REG_SLICER_CFG][SLICER_SCALE_LSB+:SCALE_W] = scale_q;
    word[REG_SLICER_CFG][SLICER_MARGIN_LSB+:MARGIN_W] = margin_q;
    word[REG_SLICER_CFG][SLICER_FOLLOW] = follow_q;

    // PRBS checker and output stream
    word[REG_PRBS_CFG][PRBS_BURST_W-1:0] = burst_q;
    word[REG_PRBS_ERRORS] = csr.prbs_errors;
    word[REG_PRBS_BEATS] = csr.prbs_beats;
    word[REG_OUT_STATUS][OUT_OCC_W-1:0] = csr.out_occupancy;
    word[REG_OUT_DROPS] = csr.out_drops;
    word[REG_PI_MANUAL][PI_W-1:0] = pi_manual_q;

    // Per-slice arrays
    word[REG_INGRESS_SLICE][SLICE_OFFSET_LSB+:OFFSET_W] = ingress_q.offset[index];
    word[REG_INGRESS_SLICE][SLICE_GAIN_LSB+:GAIN_W] = ingress_q.gain[index];
    word[REG_INGRESS_SLICE][SLICE_ALIGN] = ingress_q.align[index];
    word[REG_SKEW_TRIM][TRIM_W-1:0] = trim_q[index];

    // MLSE
    word[REG_MLSE_CTRL][MLSE_ENABLE] = mlse_en_q;
    word[REG_MLSE_CTRL][MLSE_STATES_LSB+:MLSE_STATES_W] = MLSE_STATES_W'(STATES);
    word[REG_MLSE_CFG][MLSE_MARGIN_LSB+:MLSE_MARGIN_W] = mlse_cfg_q.margin;
    word[REG_MLSE_CFG][MLSE_SHIFT_LSB+:MLSE_SHIFT_W] = mlse_cfg_q.bm_shift;
    word[REG_MLSE_MERGES] = csr.mlse_merges;
    word[REG_MLSE_VECTORS] = csr.mlse_vectors;

    // Level estimator
    word[REG_LEVEL_CTRL][LEVEL_FREEZE] = level_freeze_q;
    word[REG_LEVEL_CTRL][LEVEL_STEP_LSB+:LEVEL_STEP_W] = level_step_q;
    word[REG_LEVEL_INIT][LEVEL_SCALE_LSB+:SCALE_W] = level_scale_q;
    word[REG_LEVEL_INIT][LEVEL_ALPHA_LSB+:ALPHA_W] = level_alpha_q;
    word[REG_LEVEL_INIT][LEVEL_BETA_LSB+:BETA_W] = level_beta;
    word[REG_LEVEL_TABLE] = APB_DATA_W'(signed'(level_entry));
    word[REG_LEVEL_WIDE] = APB_DATA_W'(signed'(level_entry));

    // Coefficient banks and loops
    for (int r = 0; r < COEF_REGS; r++) begin
      word[COEF_FIRST+r] = coef_word[r];
    end
    for (int r = 0; r < LOOP_REGS; r++) begin
      word[LOOP_FIRST+r] = loop_word[r];
    end

    // Calibration and monitor
    for (int r = 0; r < CAL_REGS; r++) begin
      word[CAL_FIRST+r] = cal_word[r];
    end
    for (int r = 0; r < MON_REGS; r++) begin
      word[MON_FIRST+r] = monitor_word[r];
    end
  end

  // Byte merge of the write data into the current word
  always_comb begin
    for (int r = 0; r < REG_COUNT; r++) begin
      word_next[r] = (word[r] & ~write_mask) | (pwdata & write_mask);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    prdata = '0;
    for (int r = 0; r < REG_COUNT; r++) begin
      prdata |= select[r] ? word[r] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  logic apply;
  logic prbs_clear;
  logic drop_clear;
  logic mlse_clear;
  logic level_init;

  assign apply      = write[REG_UPDATE] & pwdata[CMD_APPLY] & write_mask[CMD_APPLY];
  assign prbs_clear = write[REG_PRBS_CTRL] & pwdata[CMD_CLEAR] & write_mask[CMD_CLEAR];
  assign drop_clear = write[REG_OUT_CTRL] & pwdata[CMD_CLEAR] & write_mask[CMD_CLEAR];
  assign mlse_clear = write[REG_MLSE_CMD] & pwdata[CMD_CLEAR] & write_mask[CMD_CLEAR];
  assign level_init = write[REG_LEVEL_CMD] & pwdata[CMD_INIT] & write_mask[CMD_INIT];

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!presetn) begin
      ctrl_q         <= '0;
      dp_ctrl_q      <= '0;
      mlse_en_q      <= 1'b0;
      mlse_cfg_q     <= MLSE_RESET;
      thr_lo_q       <= THR_LO_RESET;
      thr_mid_q      <= THR_MID_RESET;
      thr_hi_q       <= THR_HI_RESET;
      scale_q        <= SCALE_RESET;
      margin_q       <= MARGIN_RESET;
      follow_q       <= FOLLOW_RESET;
      ingress_q      <= INGRESS_RESET;
      los_cfg_q      <= LOS_RESET;
      burst_q        <= BURST_RESET;
      pi_manual_q    <= '0;
      trim_q         <= '0;
      level_freeze_q <= LEVEL_FREEZE_RESET;
      level_step_q   <= LEVEL_STEP_RESET;
      level_scale_q  <= LEVEL_SCALE_RESET;
      level_alpha_q  <= LEVEL_ALPHA_RESET;
    end else begin
      if (write[REG_CTRL]) begin
        ctrl_q.lane_en    <= word_next[REG_CTRL][CTRL_LANE_EN];
        ctrl_q.out_en     <= word_next[REG_CTRL][CTRL_OUT_EN];
        ctrl_q.prbs_en    <= word_next[REG_CTRL][CTRL_PRBS_EN];
        ctrl_q.host_lock  <= word_next[REG_CTRL][CTRL_HOST_LOCK];
        ctrl_q.coef_owner <= word_next[REG_CTRL][CTRL_COEF_OWNER];
      end

      if (write[REG_DP_CTRL]) begin
        dp_ctrl_q.precode_en  <= word_next[REG_DP_CTRL][DP_PRECODE_EN];
        dp_ctrl_q.path_mlse   <= word_next[REG_DP_CTRL][DP_PATH_MLSE];
        dp_ctrl_q.thr_derived <= word_next[REG_DP_CTRL][DP_THR_DERIVED];
      end

      if (write[REG_LOS_THRESH]) begin
        los_cfg_q.low  <= word_next[REG_LOS_THRESH][LOS_LOW_LSB+:LOS_LEVEL_W];
        los_cfg_q.high <= word_next[REG_LOS_THRESH][LOS_HIGH_LSB+:LOS_LEVEL_W];
      end

      if (write[REG_LOS_TIME]) begin
        los_cfg_q.win_log2      <= word_next[REG_LOS_TIME][LOS_WIN_LSB+:LOS_WIN_W];
        los_cfg_q.assert_count  <= word_next[REG_LOS_TIME][LOS_ASSERT_LSB+:LOS_COUNT_W];
        los_cfg_q.release_count <= word_next[REG_LOS_TIME][LOS_RELEASE_LSB+:LOS_COUNT_W];
      end

      if (write[REG_SLICER_THR_LO]) begin
        thr_lo_q <= word_next[REG_SLICER_THR_LO][Y_W-1:0];
      end

      if (write[REG_SLICER_THR_MID]) begin
        thr_mid_q <= word_next[REG_SLICER_THR_MID][Y_W-1:0];
      end

      if (write[REG_SLICER_THR_HI]) begin
        thr_hi_q <= word_next[REG_SLICER_THR_HI][Y_W-1:0];
      end

      if (write[REG_SLICER_CFG]) begin
        scale_q  <= word_next[REG_SLICER_CFG][SLICER_SCALE_LSB+:SCALE_W];
        margin_q <= word_next[REG_SLICER_CFG][SLICER_MARGIN_LSB+:MARGIN_W];
        follow_q <= word_next[REG_SLICER_CFG][SLICER_FOLLOW];
      end

      if (write[REG_PRBS_CFG]) begin
        burst_q <= word_next[REG_PRBS_CFG][PRBS_BURST_W-1:0];
      end

      if (write[REG_PI_MANUAL]) begin
        pi_manual_q <= word_next[REG_PI_MANUAL][PI_W-1:0];
      end

      if (write[REG_INGRESS_SLICE]) begin
        ingress_q.offset[index] <= word_next[REG_INGRESS_SLICE][SLICE_OFFSET_LSB+:OFFSET_W];
        ingress_q.gain[index]   <= word_next[REG_INGRESS_SLICE][SLICE_GAIN_LSB+:GAIN_W];
        ingress_q.align[index]  <= word_next[REG_INGRESS_SLICE][SLICE_ALIGN];
      end

      if (write[REG_SKEW_TRIM]) begin
        trim_q[index] <= word_next[REG_SKEW_TRIM][TRIM_W-1:0];
      end

      if (write[REG_MLSE_CTRL]) begin
        mlse_en_q <= word_next[REG_MLSE_CTRL][MLSE_ENABLE];
      end

      if (write[REG_MLSE_CFG]) begin
        mlse_cfg_q.margin   <= word_next[REG_MLSE_CFG][MLSE_MARGIN_LSB+:MLSE_MARGIN_W];
        mlse_cfg_q.bm_shift <= word_next[REG_MLSE_CFG][MLSE_SHIFT_LSB+:MLSE_SHIFT_W];
      end

      if (write[REG_LEVEL_CTRL]) begin
        level_freeze_q <= word_next[REG_LEVEL_CTRL][LEVEL_FREEZE];
        level_step_q   <= word_next[REG_LEVEL_CTRL][LEVEL_STEP_LSB+:LEVEL_STEP_W];
      end

      if (write[REG_LEVEL_INIT]) begin
        level_scale_q <= word_next[REG_LEVEL_INIT][LEVEL_SCALE_LSB+:SCALE_W];
        level_alpha_q <= word_next[REG_LEVEL_INIT][LEVEL_ALPHA_LSB+:ALPHA_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Active copies
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!presetn) begin
      precode_active_q <= 1'b0;
      path_active_q    <= 1'b0;
      slicer_active_q  <= SLICER_RESET;
      ingress_active_q <= INGRESS_RESET;
      mlse_active_q    <= MLSE_RESET;
    end else if (apply) begin
      precode_active_q        <= dp_ctrl_q.precode_en;
      path_active_q           <= dp_ctrl_q.path_mlse;
      slicer_active_q.derived <= dp_ctrl_q.thr_derived;
      slicer_active_q.thr_lo  <= thr_lo_q;
      slicer_active_q.thr_mid <= thr_mid_q;
      slicer_active_q.thr_hi  <= thr_hi_q;
      slicer_active_q.scale   <= scale_q;
      slicer_active_q.margin  <= margin_q;
      slicer_active_q.follow  <= follow_q;
      ingress_active_q        <= ingress_q;
      mlse_active_q           <= mlse_cfg_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Lane configuration
  // ---------------------------------------------------------------------------
  assign csr.lane_en                = ctrl_q.lane_en;
  assign csr.out_en                 = ctrl_q.out_en;
  assign csr.locked                 = link_locked;
  assign csr.los_cfg                = los_cfg_q;
  assign csr.prbs_clear             = prbs_clear;
  assign csr.drop_clear             = drop_clear;
  assign csr.ingress_cfg            = ingress_active_q;
  assign csr.slicer_cfg             = slicer_active_q;
  assign csr.decoder_cfg.precode_en = precode_active_q;
  assign csr.decoder_cfg.prbs_en    = ctrl_q.prbs_en;
  assign csr.decoder_cfg.burst      = burst_q;
  assign csr.path_mlse              = seq.active ? seq.path_mlse : path_active_q;
  assign csr.mlse_cfg               = mlse_active_q;
  assign csr.mlse_en                = seq.active ? seq.mlse_en : mlse_en_q;
  assign csr.mlse_clear             = mlse_clear;

  // ---------------------------------------------------------------------------
  // Eight-state target
  // ---------------------------------------------------------------------------
  if (STATES == MLSE_WIDE_STATES) begin : g_level_beta
    logic [BETA_W-1:0] level_beta_q;

    always_ff @(posedge clk) begin
      if (!presetn) begin
        level_beta_q <= LEVEL_BETA_RESET;
      end else if (write[REG_LEVEL_INIT]) begin
        level_beta_q <= word_next[REG_LEVEL_INIT][LEVEL_BETA_LSB+:BETA_W];
      end
    end

    assign level_beta = level_beta_q;
  end else begin : g_no_level_beta
    assign level_beta = '0;
  end

  // ---------------------------------------------------------------------------
  // Level table requests
  // ---------------------------------------------------------------------------
  // An entry that LEVEL_WIDE names beyond the table of the build reads 0 and
  // drops its writes without an error.
  assign level_present         = int'(entry) < LEVEL_ENTRIES_BUILT;
  assign level_entry           = level_present ? level_host.entry[entry[LEVEL_ENTRY_W-1:0]] : '0;
  assign level_write           = (write[REG_LEVEL_TABLE] | write[REG_LEVEL_WIDE]) & level_present;

  assign level_host.wr         = level_write;
  assign level_host.wr_index   = entry;
  assign level_host.wr_data    = pwdata[LEVEL_ACC_W-1:0];
  assign level_host.wr_bytes   = level_write ? pstrb[1:0] : '0;
  assign level_host.init       = level_init;
  assign level_host.freeze     = level_freeze_q;
  assign level_host.step       = level_step_q;
  assign level_host.init_scale = level_scale_q;
  assign level_host.init_alpha = level_alpha_q;
  assign level_host.init_beta  = level_beta;

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  dm_regs_irq u_irq (
      .clk         (clk),
      .presetn     (presetn),
      .los         (csr.los),
      .prbs_locked (csr.prbs_locked),
      .locked      (link_locked),
      .out_drop    (csr.out_drop),
      .refused     (refused),
      .commit_done (coef_host.commit_done),
      .relock      (loop_csr.seq_relock),
      .clear       (write[REG_IRQ_STATUS] ? pwdata[IRQ_W-1:0] & write_mask[IRQ_W-1:0] : '0),
      .enable_write(write[REG_IRQ_ENABLE]),
      .enable_data (word_next[REG_IRQ_ENABLE][IRQ_W-1:0]),
      .status      (irq_status),
      .enable      (irq_enable),
      .irq         (irq)
  );

  // ---------------------------------------------------------------------------
  // Port registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!presetn) begin
      pi_code   <= '0;
      skew_trim <= '0;
    end else begin
      pi_code   <= phase.enable ? phase.code : pi_manual_q;
      skew_trim <= cal.enable ? cal.trim : trim_q;
    end
  end

endmodule
