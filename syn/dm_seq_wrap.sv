// =============================================================================
// dm_seq_wrap.sv : flat-port wrapper of the link sequencer
// =============================================================================

module dm_seq_wrap
  import dm_pkg::*;
#(
    parameter int LANES  = LANE_WIDTH_DEFAULT,
    parameter int STATES = MLSE_STATES
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   early_tap_valid,
    input  logic                                                   early_tap_mlse,
    input  logic          [         LANES-1:0][           Y_W-1:0] early_tap_y,
    input  logic          [         LANES-1:0][         SYM_W-1:0] early_tap_sym,
    input  logic          [         LANES-1:0]                     early_tap_rel,
    input  logic                                                   late_tap_valid,
    input  logic                                                   late_tap_mlse,
    input  logic          [         LANES-1:0][           Y_W-1:0] late_tap_y,
    input  logic          [         LANES-1:0][         SYM_W-1:0] late_tap_sym,
    input  logic          [         LANES-1:0]                     late_tap_rel,
    input  logic                                                   csr_lane_en,
    input  logic                                                   csr_los,
    input  logic                                                   csr_prbs_locked,
    input  logic                                                   csr_mlse_en,
    input  slicer_cfg_t                                            csr_slicer_cfg,
    input  seq_cfg_t                                               loop_csr_seq_cfg,
    input  adapt_cfg_t                                             loop_csr_adapt_cfg,
    input  logic                                                   loop_csr_relock_cmd,
    output relock_cause_e                                          loop_csr_seq_cause,
    output logic          [    SEQ_BINS_W-1:0]                     loop_csr_seq_bin,
    output logic          [       COUNT_W-1:0]                     loop_csr_seq_relocks,
    output logic          [       COUNT_W-1:0]                     loop_csr_seq_lock_time,
    output logic                                                   loop_csr_seq_relock,
    output logic                                                   loop_csr_seq_hold,
    output logic          [PRESET_INDEX_W-1:0]                     loop_csr_seq_preset,
    output logic          [PRESET_INDEX_W-1:0]                     loop_csr_seq_last,
    output logic                                                   loop_csr_seq_last_valid,
    output logic          [       PRESETS-1:0][PRESET_INDEX_W-1:0] loop_csr_seq_order,
    output logic          [       PRESETS-1:0][   SEQ_SCORE_W-1:0] loop_csr_seq_score,
    input  logic          [       SCALE_W-1:0]                     target_scale,
    input  logic          [       ALPHA_W-1:0]                     target_alpha,
    input  logic signed   [        BETA_W-1:0]                     target_beta,
    input  logic                                                   target_acquire,
    output logic                                                   coef_adapt_enable,
    output logic                                                   coef_seq_preset,
    output logic                                                   coef_seq_shadow,
    output logic          [PRESET_INDEX_W-1:0]                     coef_seq_index,
    output logic                                                   coef_seq_hold,
    input  coef_owner_e                                            coef_owner,
    input  logic                                                   coef_commit_done,
    input  commit_src_e                                            coef_commit_src,
    output logic                                                   level_seq_init,
    output logic          [       SCALE_W-1:0]                     level_seq_scale,
    output logic          [       ALPHA_W-1:0]                     level_seq_alpha,
    output logic          [        BETA_W-1:0]                     level_seq_beta,
    input  logic                                                   phase_prop_valid,
    input  logic          [    CDR_PROP_W-1:0]                     phase_prop,
    output logic                                                   seq_active,
    output seq_state_e                                             seq_state,
    output logic                                                   seq_locked,
    output logic                                                   seq_acq_start,
    output logic                                                   seq_cdr_run,
    output logic                                                   seq_cdr_late,
    output logic                                                   seq_cdr_hold,
    output logic                                                   seq_track_gains,
    output logic                                                   seq_adapt_allow,
    output logic                                                   seq_mlse_mode,
    output logic                                                   seq_mlse_en,
    output logic                                                   seq_path_mlse,
    output logic                                                   seq_freq_preset,
    output logic                                                   seq_rank,
    output logic          [        FREQ_W-1:0]                     seq_freq_bin,
    output logic                                                   seq_scale_load,
    output logic          [       SCALE_W-1:0]                     seq_scale_init
);

  dm_decision_if #(.LANES(LANES)) early_tap ();
  dm_decision_if #(.LANES(LANES)) late_tap ();
  dm_csr_if csr ();
  dm_loop_csr_if loop_csr ();
  dm_target_if target ();
  dm_coef_if coef ();
  dm_level_host_if level ();
  dm_phase_if phase ();
  dm_seq_if seq ();

  assign early_tap.valid     = early_tap_valid;
  assign early_tap.mlse      = early_tap_mlse;
  assign early_tap.y         = early_tap_y;
  assign early_tap.sym       = early_tap_sym;
  assign early_tap.rel       = early_tap_rel;

  assign late_tap.valid      = late_tap_valid;
  assign late_tap.mlse       = late_tap_mlse;
  assign late_tap.y          = late_tap_y;
  assign late_tap.sym        = late_tap_sym;
  assign late_tap.rel        = late_tap_rel;

  assign csr.lane_en         = csr_lane_en;
  assign csr.los             = csr_los;
  assign csr.prbs_locked     = csr_prbs_locked;
  assign csr.mlse_en         = csr_mlse_en;
  assign csr.slicer_cfg      = csr_slicer_cfg;

  assign loop_csr.seq_cfg    = loop_csr_seq_cfg;
  assign loop_csr.adapt_cfg  = loop_csr_adapt_cfg;
  assign loop_csr.relock_cmd = loop_csr_relock_cmd;

  assign target.scale        = target_scale;
  assign target.alpha        = target_alpha;
  assign target.beta         = target_beta;
  assign target.acquire      = target_acquire;

  assign coef.owner          = coef_owner;
  assign coef.commit_done    = coef_commit_done;
  assign coef.commit_src     = coef_commit_src;

  assign phase.prop_valid    = phase_prop_valid;
  assign phase.prop          = phase_prop;

  dm_seq #(
      .LANES (LANES),
      .STATES(STATES)
  ) u_unit (
      .clk      (clk),
      .rst_n    (rst_n),
      .early_tap(early_tap),
      .late_tap (late_tap),
      .csr      (csr),
      .loop_csr (loop_csr),
      .target   (target),
      .coef     (coef),
      .level    (level),
      .phase    (phase),
      .seq      (seq)
  );

  assign loop_csr_seq_cause      = loop_csr.seq_cause;
  assign loop_csr_seq_bin        = loop_csr.seq_bin;
  assign loop_csr_seq_relocks    = loop_csr.seq_relocks;
  assign loop_csr_seq_lock_time  = loop_csr.seq_lock_time;
  assign loop_csr_seq_relock     = loop_csr.seq_relock;
  assign loop_csr_seq_hold       = loop_csr.seq_hold;
  assign loop_csr_seq_preset     = loop_csr.seq_preset;
  assign loop_csr_seq_last       = loop_csr.seq_last;
  assign loop_csr_seq_last_valid = loop_csr.seq_last_valid;
  assign loop_csr_seq_order      = loop_csr.seq_order;
  assign loop_csr_seq_score      = loop_csr.seq_score;

  assign coef_adapt_enable       = coef.adapt_enable;
  assign coef_seq_preset         = coef.seq_preset;
  assign coef_seq_shadow         = coef.seq_shadow;
  assign coef_seq_index          = coef.seq_index;
  assign coef_seq_hold           = coef.seq_hold;

  assign level_seq_init          = level.seq_init;
  assign level_seq_scale         = level.seq_scale;
  assign level_seq_alpha         = level.seq_alpha;
  assign level_seq_beta          = level.seq_beta;

  assign seq_active              = seq.active;
  assign seq_state               = seq.state;
  assign seq_locked              = seq.locked;
  assign seq_acq_start           = seq.acq_start;
  assign seq_cdr_run             = seq.cdr_run;
  assign seq_cdr_late            = seq.cdr_late;
  assign seq_cdr_hold            = seq.cdr_hold;
  assign seq_track_gains         = seq.track_gains;
  assign seq_adapt_allow         = seq.adapt_allow;
  assign seq_mlse_mode           = seq.mlse_mode;
  assign seq_mlse_en             = seq.mlse_en;
  assign seq_path_mlse           = seq.path_mlse;
  assign seq_freq_preset         = seq.freq_preset;
  assign seq_rank                = seq.rank;
  assign seq_freq_bin            = seq.freq_bin;
  assign seq_scale_load          = seq.scale_load;
  assign seq_scale_init          = seq.scale_init;

endmodule
