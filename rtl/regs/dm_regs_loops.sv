// =============================================================================
// dm_regs_loops.sv : clock recovery, adaptation and sequencer registers
// =============================================================================

module dm_regs_loops
  import dm_pkg::*;
  import dm_regs_pkg::*;
#(
    parameter int STATES = MLSE_STATES
) (
    input  logic                                                clk,
    input  logic                                                presetn,
    input  logic               [ LOOP_REGS-1:0]                 write,
    input  logic               [APB_DATA_W-1:0]                 pwdata,
    input  logic               [APB_DATA_W-1:0]                 write_mask,
    input  logic               [      PI_W-1:0]                 pi_manual,
    input  seq_state_e                                          seq_state,
           dm_target_if.unit                                    target,
           dm_loop_csr_if.regs                                  loop_csr,
    output logic               [ LOOP_REGS-1:0][APB_DATA_W-1:0] word
);

  // ---------------------------------------------------------------------------
  // Register selects
  // ---------------------------------------------------------------------------
  localparam int CDR_CTRL = REG_CDR_CTRL - LOOP_FIRST;
  localparam int CDR_GAIN = REG_CDR_GAIN - LOOP_FIRST;
  localparam int CDR_OFFSET = REG_CDR_OFFSET - LOOP_FIRST;
  localparam int CDR_FREQ = REG_CDR_FREQ - LOOP_FIRST;
  localparam int CDR_PHASE = REG_CDR_PHASE - LOOP_FIRST;
  localparam int ADAPT_CTRL = REG_ADAPT_CTRL - LOOP_FIRST;
  localparam int ADAPT_INIT = REG_ADAPT_INIT - LOOP_FIRST;
  localparam int ADAPT_TARGET = REG_ADAPT_TARGET - LOOP_FIRST;
  localparam int ADAPT_UPDATES = REG_ADAPT_UPDATES - LOOP_FIRST;
  localparam int SEQ_CTRL = REG_SEQ_CTRL - LOOP_FIRST;
  localparam int SEQ_LOCK = REG_SEQ_LOCK - LOOP_FIRST;
  localparam int SEQ_FREQ = REG_SEQ_FREQ - LOOP_FIRST;
  localparam int SEQ_TIME = REG_SEQ_TIME - LOOP_FIRST;
  localparam int SEQ_LIMIT = REG_SEQ_LIMIT - LOOP_FIRST;
  localparam int SEQ_STATUS = REG_SEQ_STATUS - LOOP_FIRST;
  localparam int SEQ_RELOCKS = REG_SEQ_RELOCKS - LOOP_FIRST;
  localparam int SEQ_CMD = REG_SEQ_CMD - LOOP_FIRST;
  localparam int SEQ_LOCK_TIME = REG_SEQ_LOCK_TIME - LOOP_FIRST;
  localparam int SEQ_RANK_CFG = REG_SEQ_RANK - LOOP_FIRST;
  localparam int SEQ_EARLY = REG_SEQ_EARLY - LOOP_FIRST;
  localparam int SEQ_SCORE01 = REG_SEQ_SCORE01 - LOOP_FIRST;
  localparam int SEQ_SCORE23 = REG_SEQ_SCORE23 - LOOP_FIRST;

  // The beta fields exist in the eight-state build only. Elsewhere
  // ADAPT_INIT.BETA keeps its reset value of 0 and ADAPT_TARGET.BETA reads 0.
  localparam bit BETA_BUILT = STATES == MLSE_WIDE_STATES;

  cdr_cfg_t cdr_q;
  adapt_cfg_t adapt_q;
  seq_cfg_t seq_q;

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------
  logic [LOOP_REGS-1:0][APB_DATA_W-1:0] word_next;

  always_comb begin
    word = '0;

    // Clock recovery
    word[CDR_CTRL][CDR_FREEZE] = cdr_q.freeze;
    word[CDR_CTRL][CDR_UPDATE_LSB+:CDR_LOG2_W] = cdr_q.update_log2;
    word[CDR_CTRL][CDR_MAX_STEP_LSB+:CDR_STEP_W] = cdr_q.max_step;
    word[CDR_GAIN][CDR_KP_ACQ_LSB+:CDR_GAIN_W] = cdr_q.kp_acq;
    word[CDR_GAIN][CDR_KI_ACQ_LSB+:CDR_GAIN_W] = cdr_q.ki_acq;
    word[CDR_GAIN][CDR_KP_TRK_LSB+:CDR_GAIN_W] = cdr_q.kp_trk;
    word[CDR_GAIN][CDR_KI_TRK_LSB+:CDR_GAIN_W] = cdr_q.ki_trk;
    word[CDR_OFFSET][CDR_OFFSET_W-1:0] = cdr_q.offset;
    word[CDR_FREQ][FREQ_W-1:0] = loop_csr.cdr_freq;
    word[CDR_PHASE][PHASE_W-1:0] = loop_csr.cdr_phase;

    // Adaptation
    word[ADAPT_CTRL][ADAPT_FREEZE] = adapt_q.freeze;
    word[ADAPT_CTRL][ADAPT_ALPHA_EN] = adapt_q.alpha_en;
    word[ADAPT_CTRL][ADAPT_DITHER] = adapt_q.dither;
    word[ADAPT_CTRL][ADAPT_MU_LSB+:ADAPT_MU_W] = adapt_q.mu;
    word[ADAPT_CTRL][ADAPT_MU_TARGET_LSB+:ADAPT_MU_W] = adapt_q.mu_target;
    word[ADAPT_CTRL][ADAPT_COMMIT_LSB+:ADAPT_LOG2_W] = adapt_q.commit_log2;
    word[ADAPT_CTRL][ADAPT_GEAR_MU_LSB+:ADAPT_MU_W] = adapt_q.gear_mu;
    word[ADAPT_CTRL][ADAPT_GEAR_TARGET_LSB+:ADAPT_MU_W] = adapt_q.gear_target;
    word[ADAPT_CTRL][ADAPT_GEAR_TIME_LSB+:ADAPT_GEAR_W] = adapt_q.gear_time;
    word[ADAPT_INIT][ADAPT_SCALE_LSB+:SCALE_W] = adapt_q.init_scale;
    word[ADAPT_INIT][ADAPT_ALPHA_LSB+:ALPHA_W] = adapt_q.init_alpha;
    word[ADAPT_INIT][ADAPT_BETA_LSB+:BETA_W] = adapt_q.init_beta;
    word[ADAPT_TARGET][ADAPT_SCALE_LSB+:SCALE_W] = target.scale;
    word[ADAPT_TARGET][ADAPT_ALPHA_LSB+:ALPHA_W] = target.alpha;
    word[ADAPT_TARGET][ADAPT_BETA_LSB+:BETA_W] = BETA_BUILT ? target.beta : '0;
    word[ADAPT_UPDATES] = loop_csr.adapt_updates;

    // Sequencer
    word[SEQ_CTRL][SEQ_AUTO] = seq_q.auto_en;
    word[SEQ_CTRL][SEQ_MLSE] = seq_q.mlse;
    word[SEQ_CTRL][SEQ_PRBS_LOL] = seq_q.prbs_lol;
    word[SEQ_CTRL][SEQ_TRACK] = seq_q.track;
    word[SEQ_LOCK][SEQ_WIN_LSB+:SEQ_WIN_W] = seq_q.win_log2;
    word[SEQ_LOCK][SEQ_DRIFT_LSB+:SEQ_DRIFT_W] = seq_q.drift;
    word[SEQ_LOCK][SEQ_THRESH_LSB+:SEQ_THRESH_W] = seq_q.thresh;
    word[SEQ_FREQ][SEQ_STEP_LSB+:FREQ_W] = seq_q.freq_step;
    word[SEQ_FREQ][SEQ_BINS_LSB+:SEQ_BINS_W] = seq_q.bin_count;
    word[SEQ_TIME][SEQ_DWELL_LSB+:SEQ_WINDOWS_W] = seq_q.dwell;
    word[SEQ_TIME][SEQ_LOCK_GOOD_LSB+:SEQ_WINDOWS_W] = seq_q.lock_good;
    word[SEQ_TIME][SEQ_TRAIN_LSB+:SEQ_WINDOWS_W] = seq_q.train;
    word[SEQ_TIME][SEQ_MLSE_LSB+:SEQ_WINDOWS_W] = seq_q.mlse_windows;
    word[SEQ_LIMIT][SEQ_TIMEOUT_LSB+:SEQ_WINDOWS_W] = seq_q.phase_timeout;
    word[SEQ_LIMIT][SEQ_LOL_LSB+:SEQ_WINDOWS_W] = seq_q.lol_count;
    word[SEQ_STATUS][SEQ_STATE_LSB+:$bits(seq_state_e)] = seq_state;
    word[SEQ_STATUS][SEQ_CAUSE_LSB+:$bits(relock_cause_e)] = loop_csr.seq_cause;
    word[SEQ_STATUS][SEQ_BIN_LSB+:SEQ_BINS_W] = loop_csr.seq_bin;
    word[SEQ_STATUS][SEQ_PRESET_LSB+:PRESET_INDEX_W] = loop_csr.seq_preset;
    word[SEQ_STATUS][SEQ_LAST_LSB+:PRESET_INDEX_W] = loop_csr.seq_last;
    word[SEQ_STATUS][SEQ_LAST_VALID] = loop_csr.seq_last_valid;
    word[SEQ_STATUS][SEQ_ORDER_LSB+:PRESETS*PRESET_INDEX_W] = loop_csr.seq_order;
    word[SEQ_RELOCKS] = loop_csr.seq_relocks;
    word[SEQ_LOCK_TIME] = loop_csr.seq_lock_time;

    // Preset ranking and early fail
    word[SEQ_RANK_CFG][SEQ_RANK_COUNT_LSB+:SEQ_RANK_COUNT_W] = seq_q.rank_count;
    word[SEQ_RANK_CFG][SEQ_RANK_LOG2_LSB+:SEQ_RANK_LOG2_W] = seq_q.rank_log2;
    word[SEQ_RANK_CFG][SEQ_RANK_STEP_LSB+:SEQ_RANK_STEP_W] = seq_q.rank_step;
    word[SEQ_EARLY][SEQ_EARLY_THRESH_LSB+:SEQ_THRESH_W] = seq_q.early_thresh;
    word[SEQ_EARLY][SEQ_EARLY_START_LSB+:SEQ_WINDOWS_W] = seq_q.early_start;
    word[SEQ_SCORE01][SEQ_SCORE_LOW_LSB+:SEQ_SCORE_W] = loop_csr.seq_score[0];
    word[SEQ_SCORE01][SEQ_SCORE_HIGH_LSB+:SEQ_SCORE_W] = loop_csr.seq_score[1];
    word[SEQ_SCORE23][SEQ_SCORE_LOW_LSB+:SEQ_SCORE_W] = loop_csr.seq_score[2];
    word[SEQ_SCORE23][SEQ_SCORE_HIGH_LSB+:SEQ_SCORE_W] = loop_csr.seq_score[3];
  end

  always_comb begin
    for (int r = 0; r < LOOP_REGS; r++) begin
      word_next[r] = (word[r] & ~write_mask) | (pwdata & write_mask);
    end
  end

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  // Fields are stored as written, including values outside their stated
  // range. The units clamp them where they are used.
  always_ff @(posedge clk) begin
    if (!presetn) begin
      cdr_q   <= CDR_RESET;
      adapt_q <= ADAPT_RESET;
      seq_q   <= SEQ_RESET;
    end else begin
      if (write[CDR_CTRL]) begin
        cdr_q.freeze      <= word_next[CDR_CTRL][CDR_FREEZE];
        cdr_q.update_log2 <= word_next[CDR_CTRL][CDR_UPDATE_LSB+:CDR_LOG2_W];
        cdr_q.max_step    <= word_next[CDR_CTRL][CDR_MAX_STEP_LSB+:CDR_STEP_W];
      end

      if (write[CDR_GAIN]) begin
        cdr_q.kp_acq <= word_next[CDR_GAIN][CDR_KP_ACQ_LSB+:CDR_GAIN_W];
        cdr_q.ki_acq <= word_next[CDR_GAIN][CDR_KI_ACQ_LSB+:CDR_GAIN_W];
        cdr_q.kp_trk <= word_next[CDR_GAIN][CDR_KP_TRK_LSB+:CDR_GAIN_W];
        cdr_q.ki_trk <= word_next[CDR_GAIN][CDR_KI_TRK_LSB+:CDR_GAIN_W];
      end

      if (write[CDR_OFFSET]) begin
        cdr_q.offset <= word_next[CDR_OFFSET][CDR_OFFSET_W-1:0];
      end

      if (write[ADAPT_CTRL]) begin
        adapt_q.freeze      <= word_next[ADAPT_CTRL][ADAPT_FREEZE];
        adapt_q.alpha_en    <= word_next[ADAPT_CTRL][ADAPT_ALPHA_EN];
        adapt_q.dither      <= word_next[ADAPT_CTRL][ADAPT_DITHER];
        adapt_q.mu          <= word_next[ADAPT_CTRL][ADAPT_MU_LSB+:ADAPT_MU_W];
        adapt_q.mu_target   <= word_next[ADAPT_CTRL][ADAPT_MU_TARGET_LSB+:ADAPT_MU_W];
        adapt_q.commit_log2 <= word_next[ADAPT_CTRL][ADAPT_COMMIT_LSB+:ADAPT_LOG2_W];
        adapt_q.gear_mu     <= word_next[ADAPT_CTRL][ADAPT_GEAR_MU_LSB+:ADAPT_MU_W];
        adapt_q.gear_target <= word_next[ADAPT_CTRL][ADAPT_GEAR_TARGET_LSB+:ADAPT_MU_W];
        adapt_q.gear_time   <= word_next[ADAPT_CTRL][ADAPT_GEAR_TIME_LSB+:ADAPT_GEAR_W];
      end

      if (write[ADAPT_INIT]) begin
        adapt_q.init_scale <= word_next[ADAPT_INIT][ADAPT_SCALE_LSB+:SCALE_W];
        adapt_q.init_alpha <= word_next[ADAPT_INIT][ADAPT_ALPHA_LSB+:ALPHA_W];
        if (BETA_BUILT) begin
          adapt_q.init_beta <= word_next[ADAPT_INIT][ADAPT_BETA_LSB+:BETA_W];
        end
      end

      if (write[SEQ_CTRL]) begin
        seq_q.auto_en  <= word_next[SEQ_CTRL][SEQ_AUTO];
        seq_q.mlse     <= word_next[SEQ_CTRL][SEQ_MLSE];
        seq_q.prbs_lol <= word_next[SEQ_CTRL][SEQ_PRBS_LOL];
        seq_q.track    <= word_next[SEQ_CTRL][SEQ_TRACK];
      end

      if (write[SEQ_LOCK]) begin
        seq_q.win_log2 <= word_next[SEQ_LOCK][SEQ_WIN_LSB+:SEQ_WIN_W];
        seq_q.drift    <= word_next[SEQ_LOCK][SEQ_DRIFT_LSB+:SEQ_DRIFT_W];
        seq_q.thresh   <= word_next[SEQ_LOCK][SEQ_THRESH_LSB+:SEQ_THRESH_W];
      end

      if (write[SEQ_FREQ]) begin
        seq_q.freq_step <= word_next[SEQ_FREQ][SEQ_STEP_LSB+:FREQ_W];
        seq_q.bin_count <= word_next[SEQ_FREQ][SEQ_BINS_LSB+:SEQ_BINS_W];
      end

      if (write[SEQ_TIME]) begin
        seq_q.dwell        <= word_next[SEQ_TIME][SEQ_DWELL_LSB+:SEQ_WINDOWS_W];
        seq_q.lock_good    <= word_next[SEQ_TIME][SEQ_LOCK_GOOD_LSB+:SEQ_WINDOWS_W];
        seq_q.train        <= word_next[SEQ_TIME][SEQ_TRAIN_LSB+:SEQ_WINDOWS_W];
        seq_q.mlse_windows <= word_next[SEQ_TIME][SEQ_MLSE_LSB+:SEQ_WINDOWS_W];
      end

      if (write[SEQ_LIMIT]) begin
        seq_q.phase_timeout <= word_next[SEQ_LIMIT][SEQ_TIMEOUT_LSB+:SEQ_WINDOWS_W];
        seq_q.lol_count     <= word_next[SEQ_LIMIT][SEQ_LOL_LSB+:SEQ_WINDOWS_W];
      end

      if (write[SEQ_RANK_CFG]) begin
        seq_q.rank_count <= word_next[SEQ_RANK_CFG][SEQ_RANK_COUNT_LSB+:SEQ_RANK_COUNT_W];
        seq_q.rank_log2  <= word_next[SEQ_RANK_CFG][SEQ_RANK_LOG2_LSB+:SEQ_RANK_LOG2_W];
        seq_q.rank_step  <= word_next[SEQ_RANK_CFG][SEQ_RANK_STEP_LSB+:SEQ_RANK_STEP_W];
      end

      if (write[SEQ_EARLY]) begin
        seq_q.early_thresh <= word_next[SEQ_EARLY][SEQ_EARLY_THRESH_LSB+:SEQ_THRESH_W];
        seq_q.early_start  <= word_next[SEQ_EARLY][SEQ_EARLY_START_LSB+:SEQ_WINDOWS_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loop settings
  // ---------------------------------------------------------------------------
  assign loop_csr.cdr_cfg    = cdr_q;
  assign loop_csr.adapt_cfg  = adapt_q;
  assign loop_csr.seq_cfg    = seq_q;
  assign loop_csr.pi_manual  = pi_manual;
  assign loop_csr.relock_cmd = write[SEQ_CMD] & pwdata[CMD_RELOCK] & write_mask[CMD_RELOCK];

  // Read-only registers never get a write strobe
  logic unused_write;
  assign unused_write = ^{
      write[CDR_FREQ],
      write[CDR_PHASE],
      write[ADAPT_TARGET],
      write[ADAPT_UPDATES],
      write[SEQ_STATUS],
      write[SEQ_RELOCKS],
      write[SEQ_LOCK_TIME],
      write[SEQ_SCORE01],
      write[SEQ_SCORE23]
  };

endmodule
