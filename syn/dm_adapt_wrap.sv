// =============================================================================
// dm_adapt_wrap.sv : flat-port wrapper of the adaptation engine
// =============================================================================

module dm_adapt_wrap
  import dm_pkg::*;
#(
    parameter int LANES  = LANE_WIDTH_DEFAULT,
    parameter int STATES = MLSE_STATES
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    samples_valid,
    input  logic        [  LANES-1:0][SAMPLE_W-1:0] samples_sample,
    input  logic                                    late_tap_valid,
    input  logic                                    late_tap_mlse,
    input  logic        [  LANES-1:0][     Y_W-1:0] late_tap_y,
    input  logic        [  LANES-1:0][   SYM_W-1:0] late_tap_sym,
    input  logic        [  LANES-1:0]               late_tap_rel,
    output logic                                    coef_adapt_wr,
    output logic        [ CURSOR_W:0]               coef_adapt_index,
    output logic        [ COEF_W-1:0]               coef_adapt_data,
    output logic                                    coef_adapt_commit,
    input  logic                                    coef_adapt_enable,
    input  coef_owner_e                             coef_owner,
    input  logic                                    coef_commit_done,
    input  commit_src_e                             coef_commit_src,
    input  logic                                    coef_adapt_cancel,
    input  logic                                    coef_reload,
    input  coef_set_t                               coef_active,
    input  logic                                    seq_active,
    input  seq_state_e                              seq_state,
    input  logic                                    seq_locked,
    input  logic                                    seq_acq_start,
    input  logic                                    seq_cdr_run,
    input  logic                                    seq_cdr_late,
    input  logic                                    seq_cdr_hold,
    input  logic                                    seq_track_gains,
    input  logic                                    seq_adapt_allow,
    input  logic                                    seq_mlse_mode,
    input  logic                                    seq_mlse_en,
    input  logic                                    seq_path_mlse,
    input  logic                                    seq_freq_preset,
    input  logic        [ FREQ_W-1:0]               seq_freq_bin,
    input  logic                                    seq_scale_load,
    input  logic        [SCALE_W-1:0]               seq_scale_init,
    input  adapt_cfg_t                              loop_csr_adapt_cfg,
    output logic        [COUNT_W-1:0]               loop_csr_adapt_updates,
    output logic        [SCALE_W-1:0]               target_scale,
    output logic        [ALPHA_W-1:0]               target_alpha,
    output logic signed [ BETA_W-1:0]               target_beta,
    output logic                                    target_acquire
);

  dm_sample_if #(.LANES(LANES)) samples ();
  dm_decision_if #(.LANES(LANES)) late_tap ();
  dm_coef_if coef ();
  dm_seq_if seq ();
  dm_loop_csr_if loop_csr ();
  dm_target_if target ();

  assign samples.valid      = samples_valid;
  assign samples.sample     = samples_sample;

  assign late_tap.valid     = late_tap_valid;
  assign late_tap.mlse      = late_tap_mlse;
  assign late_tap.y         = late_tap_y;
  assign late_tap.sym       = late_tap_sym;
  assign late_tap.rel       = late_tap_rel;

  assign coef.adapt_enable  = coef_adapt_enable;
  assign coef.owner         = coef_owner;
  assign coef.commit_done   = coef_commit_done;
  assign coef.commit_src    = coef_commit_src;
  assign coef.adapt_cancel  = coef_adapt_cancel;
  assign coef.reload        = coef_reload;
  assign coef.active        = coef_active;

  assign seq.active         = seq_active;
  assign seq.state          = seq_state;
  assign seq.locked         = seq_locked;
  assign seq.acq_start      = seq_acq_start;
  assign seq.cdr_run        = seq_cdr_run;
  assign seq.cdr_late       = seq_cdr_late;
  assign seq.cdr_hold       = seq_cdr_hold;
  assign seq.track_gains    = seq_track_gains;
  assign seq.adapt_allow    = seq_adapt_allow;
  assign seq.mlse_mode      = seq_mlse_mode;
  assign seq.mlse_en        = seq_mlse_en;
  assign seq.path_mlse      = seq_path_mlse;
  assign seq.freq_preset    = seq_freq_preset;
  assign seq.freq_bin       = seq_freq_bin;
  assign seq.scale_load     = seq_scale_load;
  assign seq.scale_init     = seq_scale_init;

  assign loop_csr.adapt_cfg = loop_csr_adapt_cfg;

  dm_adapt #(
      .LANES (LANES),
      .STATES(STATES)
  ) u_unit (
      .clk     (clk),
      .rst_n   (rst_n),
      .samples (samples),
      .late_tap(late_tap),
      .coef    (coef),
      .seq     (seq),
      .loop_csr(loop_csr),
      .target  (target)
  );

  assign coef_adapt_wr          = coef.adapt_wr;
  assign coef_adapt_index       = coef.adapt_index;
  assign coef_adapt_data        = coef.adapt_data;
  assign coef_adapt_commit      = coef.adapt_commit;

  assign loop_csr_adapt_updates = loop_csr.adapt_updates;

  assign target_scale           = target.scale;
  assign target_alpha           = target.alpha;
  assign target_beta            = target.beta;
  assign target_acquire         = target.acquire;

endmodule
