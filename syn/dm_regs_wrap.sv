// =============================================================================
// dm_regs_wrap.sv : flat-port wrapper of the register file
// =============================================================================

module dm_regs_wrap
  import dm_pkg::*;
  import dm_regs_pkg::*;
  import dm_tical_pkg::*;
  import dm_monitor_pkg::*;
#(
    parameter  int STATES  = MLSE_STATES,
    localparam int ENTRIES = mlse_entries(STATES)
) (
    input  logic                                                       clk,
    input  logic                                                       presetn,
    input  logic                                                       rst_n,
    input  logic                                                       psel,
    input  logic                                                       penable,
    input  logic                                                       pwrite,
    input  logic          [        APB_ADDR_W-1:0]                     paddr,
    input  logic          [        APB_DATA_W-1:0]                     pwdata,
    input  logic          [        APB_STRB_W-1:0]                     pstrb,
    input  logic          [                   2:0]                     pprot,
    output logic          [        APB_DATA_W-1:0]                     prdata,
    output logic                                                       pready,
    output logic                                                       pslverr,
    output logic                                                       csr_lane_en,
    output logic                                                       csr_out_en,
    output logic                                                       csr_locked,
    output los_cfg_t                                                   csr_los_cfg,
    output logic                                                       csr_prbs_clear,
    output logic                                                       csr_drop_clear,
    output ingress_cfg_t                                               csr_ingress_cfg,
    output slicer_cfg_t                                                csr_slicer_cfg,
    output decoder_cfg_t                                               csr_decoder_cfg,
    output logic                                                       csr_path_mlse,
    output mlse_cfg_t                                                  csr_mlse_cfg,
    output logic                                                       csr_mlse_en,
    output logic                                                       csr_mlse_clear,
    input  logic          [           COUNT_W-1:0]                     csr_mlse_merges,
    input  logic          [           COUNT_W-1:0]                     csr_mlse_vectors,
    input  logic                                                       csr_los,
    input  logic                                                       csr_prbs_locked,
    input  logic          [           COUNT_W-1:0]                     csr_prbs_errors,
    input  logic          [           COUNT_W-1:0]                     csr_prbs_beats,
    input  logic          [         OUT_OCC_W-1:0]                     csr_out_occupancy,
    input  logic          [           COUNT_W-1:0]                     csr_out_drops,
    input  logic                                                       csr_out_drop,
    input  logic                                                       csr_out_active,
    output logic                                                       coef_host_wr_shadow,
    output logic                                                       coef_host_wr_staging,
    output logic          [            CURSOR_W:0]                     coef_host_wr_index,
    output logic          [            COEF_W-1:0]                     coef_host_wr_data,
    output logic                                                       coef_host_commit,
    output logic                                                       coef_host_publish,
    output logic          [    PRESET_INDEX_W-1:0]                     coef_host_publish_index,
    output logic          [    PRESET_INDEX_W-1:0]                     coef_host_preset_sel,
    output logic                                                       coef_host_owner_wr,
    output coef_owner_e                                                coef_host_owner_req,
    input  coef_owner_e                                                coef_host_owner,
    input  logic                                                       coef_host_pending,
    input  commit_src_e                                                coef_host_last_src,
    input  logic          [                  15:0]                     coef_host_commit_count,
    input  logic                                                       coef_host_commit_done,
    input  coef_set_t                                                  coef_host_active,
    input  coef_set_t                                                  coef_host_shadow,
    input  coef_set_t                                                  coef_host_staging,
    input  coef_set_t                                                  coef_host_preset,
    input  logic                                                       phase_enable,
    input  logic          [              PI_W-1:0]                     phase_code,
    input  logic                                                       cal_enable,
    input  logic          [            SLICES-1:0][      OFFSET_W-1:0] cal_offset,
    input  logic          [            SLICES-1:0][        GAIN_W-1:0] cal_gain,
    input  logic          [            SLICES-1:0][        TRIM_W-1:0] cal_trim,
    output tical_cfg_t                                                 tical_csr_cfg,
    output logic          [            SLICES-1:0]                     tical_csr_manual,
    output logic          [            SLICES-1:0][      OFFSET_W-1:0] tical_csr_offset,
    output logic          [            SLICES-1:0][        GAIN_W-1:0] tical_csr_gain,
    output logic          [            SLICES-1:0][        TRIM_W-1:0] tical_csr_trim,
    input  logic          [            SLICES-1:0]                     tical_csr_saturated,
    input  logic          [     TICAL_LEVEL_W-1:0]                     tical_csr_level,
    input  logic          [           COUNT_W-1:0]                     tical_csr_updates,
    output hist_cfg_t                                                  monitor_csr_hist_cfg,
    output logic          [        SNR_LOG2_W-1:0]                     monitor_csr_snr_log2,
    output logic                                                       monitor_csr_hist_start,
    output logic                                                       monitor_csr_snapshot,
    output logic                                                       monitor_csr_clear,
    output logic                                                       monitor_csr_index_write,
    output logic          [        HIST_BIN_W-1:0]                     monitor_csr_index_data,
    output logic                                                       monitor_csr_data_read,
    input  hist_state_e                                                monitor_csr_hist_state,
    input  logic          [        HIST_BIN_W-1:0]                     monitor_csr_hist_index,
    input  logic          [           COUNT_W-1:0]                     monitor_csr_hist_data,
    input  logic          [      MON_COUNTERS-1:0][       COUNT_W-1:0] monitor_csr_counters,
    input  logic          [         SNR_SUM_W-1:0]                     monitor_csr_snr_signal,
    input  logic          [         SNR_SUM_W-1:0]                     monitor_csr_snr_error,
    input  logic          [          SNR_DB_W-1:0]                     monitor_csr_snr_db,
    input  logic          [     SNR_WINDOWS_W-1:0]                     monitor_csr_snr_windows,
    output logic                                                       level_host_wr,
    output logic          [LEVEL_WIDE_INDEX_W-1:0]                     level_host_wr_index,
    output logic          [       LEVEL_ACC_W-1:0]                     level_host_wr_data,
    output logic          [                   1:0]                     level_host_wr_bytes,
    output logic                                                       level_host_init,
    output logic                                                       level_host_freeze,
    output logic          [      LEVEL_STEP_W-1:0]                     level_host_step,
    output logic          [           SCALE_W-1:0]                     level_host_init_scale,
    output logic          [           ALPHA_W-1:0]                     level_host_init_alpha,
    output logic          [            BETA_W-1:0]                     level_host_init_beta,
    input  logic          [           ENTRIES-1:0][   LEVEL_ACC_W-1:0] level_host_entry,
    output cdr_cfg_t                                                   loop_csr_cdr_cfg,
    output adapt_cfg_t                                                 loop_csr_adapt_cfg,
    output seq_cfg_t                                                   loop_csr_seq_cfg,
    output logic          [              PI_W-1:0]                     loop_csr_pi_manual,
    output logic                                                       loop_csr_relock_cmd,
    input  logic          [            FREQ_W-1:0]                     loop_csr_cdr_freq,
    input  logic          [           PHASE_W-1:0]                     loop_csr_cdr_phase,
    input  logic          [           COUNT_W-1:0]                     loop_csr_adapt_updates,
    input  relock_cause_e                                              loop_csr_seq_cause,
    input  logic          [        SEQ_BINS_W-1:0]                     loop_csr_seq_bin,
    input  logic          [           COUNT_W-1:0]                     loop_csr_seq_relocks,
    input  logic          [           COUNT_W-1:0]                     loop_csr_seq_lock_time,
    input  logic                                                       loop_csr_seq_relock,
    input  logic                                                       loop_csr_seq_hold,
    input  logic          [    PRESET_INDEX_W-1:0]                     loop_csr_seq_preset,
    input  logic          [    PRESET_INDEX_W-1:0]                     loop_csr_seq_last,
    input  logic                                                       loop_csr_seq_last_valid,
    input  logic          [           PRESETS-1:0][PRESET_INDEX_W-1:0] loop_csr_seq_order,
    input  logic          [           PRESETS-1:0][   SEQ_SCORE_W-1:0] loop_csr_seq_score,
    input  logic                                                       seq_active,
    input  seq_state_e                                                 seq_state,
    input  logic                                                       seq_locked,
    input  logic                                                       seq_acq_start,
    input  logic                                                       seq_cdr_run,
    input  logic                                                       seq_cdr_late,
    input  logic                                                       seq_cdr_hold,
    input  logic                                                       seq_track_gains,
    input  logic                                                       seq_adapt_allow,
    input  logic                                                       seq_mlse_mode,
    input  logic                                                       seq_mlse_en,
    input  logic                                                       seq_path_mlse,
    input  logic                                                       seq_freq_preset,
    input  logic          [            FREQ_W-1:0]                     seq_freq_bin,
    input  logic          [           SCALE_W-1:0]                     target_scale,
    input  logic          [           ALPHA_W-1:0]                     target_alpha,
    input  logic signed   [            BETA_W-1:0]                     target_beta,
    output logic          [              PI_W-1:0]                     pi_code,
    output logic          [            SLICES-1:0][        TRIM_W-1:0] skew_trim,
    output logic                                                       irq
);

  dm_csr_if csr ();
  dm_coef_host_if coef_host ();
  dm_phase_if phase ();
  dm_cal_if cal ();
  dm_tical_csr_if tical_csr ();
  dm_monitor_csr_if monitor_csr ();
  dm_level_host_if #(.ENTRIES(ENTRIES)) level_host ();
  dm_loop_csr_if loop_csr ();
  dm_seq_if seq ();
  dm_target_if target ();

  assign csr.mlse_merges         = csr_mlse_merges;
  assign csr.mlse_vectors        = csr_mlse_vectors;
  assign csr.los                 = csr_los;
  assign csr.prbs_locked         = csr_prbs_locked;
  assign csr.prbs_errors         = csr_prbs_errors;
  assign csr.prbs_beats          = csr_prbs_beats;
  assign csr.out_occupancy       = csr_out_occupancy;
  assign csr.out_drops           = csr_out_drops;
  assign csr.out_drop            = csr_out_drop;
  assign csr.out_active          = csr_out_active;

  assign coef_host.owner         = coef_host_owner;
  assign coef_host.pending       = coef_host_pending;
  assign coef_host.last_src      = coef_host_last_src;
  assign coef_host.commit_count  = coef_host_commit_count;
  assign coef_host.commit_done   = coef_host_commit_done;
  assign coef_host.active        = coef_host_active;
  assign coef_host.shadow        = coef_host_shadow;
  assign coef_host.staging       = coef_host_staging;
  assign coef_host.preset        = coef_host_preset;

  assign phase.enable            = phase_enable;
  assign phase.code              = phase_code;

  assign cal.enable              = cal_enable;
  assign cal.offset              = cal_offset;
  assign cal.gain                = cal_gain;
  assign cal.trim                = cal_trim;

  assign level_host.entry        = level_host_entry;

  assign tical_csr.saturated     = tical_csr_saturated;
  assign tical_csr.level         = tical_csr_level;
  assign tical_csr.updates       = tical_csr_updates;

  assign monitor_csr.hist_state  = monitor_csr_hist_state;
  assign monitor_csr.hist_index  = monitor_csr_hist_index;
  assign monitor_csr.hist_data   = monitor_csr_hist_data;
  assign monitor_csr.counters    = monitor_csr_counters;
  assign monitor_csr.snr_signal  = monitor_csr_snr_signal;
  assign monitor_csr.snr_error   = monitor_csr_snr_error;
  assign monitor_csr.snr_db      = monitor_csr_snr_db;
  assign monitor_csr.snr_windows = monitor_csr_snr_windows;

  assign loop_csr.cdr_freq       = loop_csr_cdr_freq;
  assign loop_csr.cdr_phase      = loop_csr_cdr_phase;
  assign loop_csr.adapt_updates  = loop_csr_adapt_updates;
  assign loop_csr.seq_cause      = loop_csr_seq_cause;
  assign loop_csr.seq_bin        = loop_csr_seq_bin;
  assign loop_csr.seq_relocks    = loop_csr_seq_relocks;
  assign loop_csr.seq_lock_time  = loop_csr_seq_lock_time;
  assign loop_csr.seq_relock     = loop_csr_seq_relock;
  assign loop_csr.seq_hold       = loop_csr_seq_hold;
  assign loop_csr.seq_preset     = loop_csr_seq_preset;
  assign loop_csr.seq_last       = loop_csr_seq_last;
  assign loop_csr.seq_last_valid = loop_csr_seq_last_valid;
  assign loop_csr.seq_order      = loop_csr_seq_order;
  assign loop_csr.seq_score      = loop_csr_seq_score;

  assign seq.active              = seq_active;
  assign seq.state               = seq_state;
  assign seq.locked              = seq_locked;
  assign seq.acq_start           = seq_acq_start;
  assign seq.cdr_run             = seq_cdr_run;
  assign seq.cdr_late            = seq_cdr_late;
  assign seq.cdr_hold            = seq_cdr_hold;
  assign seq.track_gains         = seq_track_gains;
  assign seq.adapt_allow         = seq_adapt_allow;
  assign seq.mlse_mode           = seq_mlse_mode;
  assign seq.mlse_en             = seq_mlse_en;
  assign seq.path_mlse           = seq_path_mlse;
  assign seq.freq_preset         = seq_freq_preset;
  assign seq.freq_bin            = seq_freq_bin;

  assign target.scale            = target_scale;
  assign target.alpha            = target_alpha;
  assign target.beta             = target_beta;

  dm_regs #(
      .STATES(STATES)
  ) u_unit (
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

  assign csr_lane_en             = csr.lane_en;
  assign csr_out_en              = csr.out_en;
  assign csr_locked              = csr.locked;
  assign csr_los_cfg             = csr.los_cfg;
  assign csr_prbs_clear          = csr.prbs_clear;
  assign csr_drop_clear          = csr.drop_clear;
  assign csr_ingress_cfg         = csr.ingress_cfg;
  assign csr_slicer_cfg          = csr.slicer_cfg;
  assign csr_decoder_cfg         = csr.decoder_cfg;
  assign csr_path_mlse           = csr.path_mlse;
  assign csr_mlse_cfg            = csr.mlse_cfg;
  assign csr_mlse_en             = csr.mlse_en;
  assign csr_mlse_clear          = csr.mlse_clear;

  assign coef_host_wr_shadow     = coef_host.wr_shadow;
  assign coef_host_wr_staging    = coef_host.wr_staging;
  assign coef_host_wr_index      = coef_host.wr_index;
  assign coef_host_wr_data       = coef_host.wr_data;
  assign coef_host_commit        = coef_host.commit;
  assign coef_host_publish       = coef_host.publish;
  assign coef_host_publish_index = coef_host.publish_index;
  assign coef_host_preset_sel    = coef_host.preset_sel;
  assign coef_host_owner_wr      = coef_host.owner_wr;
  assign coef_host_owner_req     = coef_host.owner_req;

  assign level_host_wr           = level_host.wr;
  assign level_host_wr_index     = level_host.wr_index;
  assign level_host_wr_data      = level_host.wr_data;
  assign level_host_wr_bytes     = level_host.wr_bytes;
  assign level_host_init         = level_host.init;
  assign level_host_freeze       = level_host.freeze;
  assign level_host_step         = level_host.step;
  assign level_host_init_scale   = level_host.init_scale;
  assign level_host_init_alpha   = level_host.init_alpha;
  assign level_host_init_beta    = level_host.init_beta;

  assign loop_csr_cdr_cfg        = loop_csr.cdr_cfg;
  assign loop_csr_adapt_cfg      = loop_csr.adapt_cfg;
  assign loop_csr_seq_cfg        = loop_csr.seq_cfg;
  assign loop_csr_pi_manual      = loop_csr.pi_manual;
  assign loop_csr_relock_cmd     = loop_csr.relock_cmd;

  assign tical_csr_cfg           = tical_csr.cfg;
  assign tical_csr_manual        = tical_csr.manual;
  assign tical_csr_offset        = tical_csr.offset;
  assign tical_csr_gain          = tical_csr.gain;
  assign tical_csr_trim          = tical_csr.trim;

  assign monitor_csr_hist_cfg    = monitor_csr.hist_cfg;
  assign monitor_csr_snr_log2    = monitor_csr.snr_log2;
  assign monitor_csr_hist_start  = monitor_csr.hist_start;
  assign monitor_csr_snapshot    = monitor_csr.snapshot;
  assign monitor_csr_clear       = monitor_csr.clear;
  assign monitor_csr_index_write = monitor_csr.index_write;
  assign monitor_csr_index_data  = monitor_csr.index_data;
  assign monitor_csr_data_read   = monitor_csr.data_read;

endmodule
