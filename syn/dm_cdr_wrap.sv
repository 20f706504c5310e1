// =============================================================================
// dm_cdr_wrap.sv : flat-port wrapper of clock recovery
// =============================================================================

module dm_cdr_wrap
  import dm_pkg::*;
#(
    parameter  int LANES   = LANE_WIDTH_DEFAULT,
    parameter  int STATES  = MLSE_STATES,
    localparam int ENTRIES = mlse_entries(STATES)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   presetn,
    input  logic                                   early_tap_valid,
    input  logic                                   early_tap_mlse,
    input  logic       [     LANES-1:0][  Y_W-1:0] early_tap_y,
    input  logic       [     LANES-1:0][SYM_W-1:0] early_tap_sym,
    input  logic       [     LANES-1:0]            early_tap_rel,
    input  logic                                   late_tap_valid,
    input  logic                                   late_tap_mlse,
    input  logic       [     LANES-1:0][  Y_W-1:0] late_tap_y,
    input  logic       [     LANES-1:0][SYM_W-1:0] late_tap_sym,
    input  logic       [     LANES-1:0]            late_tap_rel,
    input  logic       [   SCALE_W-1:0]            target_scale,
    input  logic       [   ALPHA_W-1:0]            target_alpha,
    input  logic       [   ENTRIES-1:0][  Y_W-1:0] levels_table_y,
    input  logic                                   seq_active,
    input  seq_state_e                             seq_state,
    input  logic                                   seq_locked,
    input  logic                                   seq_acq_start,
    input  logic                                   seq_cdr_run,
    input  logic                                   seq_cdr_late,
    input  logic                                   seq_cdr_hold,
    input  logic                                   seq_track_gains,
    input  logic                                   seq_adapt_allow,
    input  logic                                   seq_mlse_mode,
    input  logic                                   seq_mlse_en,
    input  logic                                   seq_path_mlse,
    input  logic                                   seq_freq_preset,
    input  logic                                   seq_rank,
    input  logic       [    FREQ_W-1:0]            seq_freq_bin,
    input  cdr_cfg_t                               loop_csr_cdr_cfg,
    input  seq_cfg_t                               loop_csr_seq_cfg,
    input  logic       [      PI_W-1:0]            loop_csr_pi_manual,
    output logic       [    FREQ_W-1:0]            loop_csr_cdr_freq,
    output logic       [   PHASE_W-1:0]            loop_csr_cdr_phase,
    output logic                                   phase_enable,
    output logic       [      PI_W-1:0]            phase_code,
    output logic                                   phase_prop_valid,
    output logic       [CDR_PROP_W-1:0]            phase_prop
);

  dm_decision_if #(.LANES(LANES)) early_tap ();
  dm_decision_if #(.LANES(LANES)) late_tap ();
  dm_target_if target ();
  dm_level_if #(.ENTRIES(ENTRIES)) levels ();
  dm_seq_if seq ();
  dm_loop_csr_if loop_csr ();
  dm_phase_if phase ();

  assign early_tap.valid    = early_tap_valid;
  assign early_tap.mlse     = early_tap_mlse;
  assign early_tap.y        = early_tap_y;
  assign early_tap.sym      = early_tap_sym;
  assign early_tap.rel      = early_tap_rel;

  assign late_tap.valid     = late_tap_valid;
  assign late_tap.mlse      = late_tap_mlse;
  assign late_tap.y         = late_tap_y;
  assign late_tap.sym       = late_tap_sym;
  assign late_tap.rel       = late_tap_rel;

  assign target.scale       = target_scale;
  assign target.alpha       = target_alpha;

  assign levels.table_y     = levels_table_y;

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
  assign seq.rank           = seq_rank;
  assign seq.freq_bin       = seq_freq_bin;

  assign loop_csr.cdr_cfg   = loop_csr_cdr_cfg;
  assign loop_csr.seq_cfg   = loop_csr_seq_cfg;
  assign loop_csr.pi_manual = loop_csr_pi_manual;

  dm_cdr #(
      .LANES (LANES),
      .STATES(STATES)
  ) u_unit (
      .clk      (clk),
      .rst_n    (rst_n),
      .presetn  (presetn),
      .early_tap(early_tap),
      .late_tap (late_tap),
      .target   (target),
      .levels   (levels),
      .seq      (seq),
      .loop_csr (loop_csr),
      .phase    (phase)
  );

  assign loop_csr_cdr_freq  = loop_csr.cdr_freq;
  assign loop_csr_cdr_phase = loop_csr.cdr_phase;

  assign phase_enable       = phase.enable;
  assign phase_code         = phase.code;
  assign phase_prop_valid   = phase.prop_valid;
  assign phase_prop         = phase.prop;

endmodule
