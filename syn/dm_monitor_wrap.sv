// =============================================================================
// dm_monitor_wrap.sv : flat-port wrapper of the link monitor
// =============================================================================

module dm_monitor_wrap
  import dm_pkg::*;
  import dm_monitor_pkg::*;
#(
    parameter  int LANES   = LANE_WIDTH_DEFAULT,
    parameter  int STATES  = MLSE_STATES,
    localparam int MERGE_W = $clog2(LANES / MLSE_BLOCK + 1)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         early_tap_valid,
    input  logic                                         early_tap_mlse,
    input  logic        [        LANES-1:0][    Y_W-1:0] early_tap_y,
    input  logic        [        LANES-1:0][  SYM_W-1:0] early_tap_sym,
    input  logic        [        LANES-1:0]              early_tap_rel,
    input  logic                                         late_tap_valid,
    input  logic                                         late_tap_mlse,
    input  logic        [        LANES-1:0][    Y_W-1:0] late_tap_y,
    input  logic        [        LANES-1:0][  SYM_W-1:0] late_tap_sym,
    input  logic        [        LANES-1:0]              late_tap_rel,
    input  logic        [      SCALE_W-1:0]              target_scale,
    input  logic        [      ALPHA_W-1:0]              target_alpha,
    input  logic signed [       BETA_W-1:0]              target_beta,
    input  logic        [      MERGE_W-1:0]              merges,
    input  logic                                         relock,
    input  logic                                         los_event,
    input  hist_cfg_t                                    csr_hist_cfg,
    input  logic        [   SNR_LOG2_W-1:0]              csr_snr_log2,
    input  logic                                         csr_hist_start,
    input  logic                                         csr_snapshot,
    input  logic                                         csr_clear,
    input  logic                                         csr_index_write,
    input  logic        [   HIST_BIN_W-1:0]              csr_index_data,
    input  logic                                         csr_data_read,
    output hist_state_e                                  csr_hist_state,
    output logic        [   HIST_BIN_W-1:0]              csr_hist_index,
    output logic        [      COUNT_W-1:0]              csr_hist_data,
    output logic        [ MON_COUNTERS-1:0][COUNT_W-1:0] csr_counters,
    output logic        [    SNR_SUM_W-1:0]              csr_snr_signal,
    output logic        [    SNR_SUM_W-1:0]              csr_snr_error,
    output logic        [     SNR_DB_W-1:0]              csr_snr_db,
    output logic        [SNR_WINDOWS_W-1:0]              csr_snr_windows
);

  dm_decision_if #(.LANES(LANES)) early_tap ();
  dm_decision_if #(.LANES(LANES)) late_tap ();
  dm_target_if target ();
  dm_monitor_csr_if csr ();

  assign early_tap.valid = early_tap_valid;
  assign early_tap.mlse  = early_tap_mlse;
  assign early_tap.y     = early_tap_y;
  assign early_tap.sym   = early_tap_sym;
  assign early_tap.rel   = early_tap_rel;

  assign late_tap.valid  = late_tap_valid;
  assign late_tap.mlse   = late_tap_mlse;
  assign late_tap.y      = late_tap_y;
  assign late_tap.sym    = late_tap_sym;
  assign late_tap.rel    = late_tap_rel;

  assign target.scale    = target_scale;
  assign target.alpha    = target_alpha;
  assign target.beta     = target_beta;

  assign csr.hist_cfg    = csr_hist_cfg;
  assign csr.snr_log2    = csr_snr_log2;
  assign csr.hist_start  = csr_hist_start;
  assign csr.snapshot    = csr_snapshot;
  assign csr.clear       = csr_clear;
  assign csr.index_write = csr_index_write;
  assign csr.index_data  = csr_index_data;
  assign csr.data_read   = csr_data_read;

  dm_monitor #(
      .LANES (LANES),
      .STATES(STATES)
  ) u_unit (
      .clk      (clk),
      .rst_n    (rst_n),
      .early_tap(early_tap),
      .late_tap (late_tap),
      .target   (target),
      .merges   (merges),
      .relock   (relock),
      .los_event(los_event),
      .csr      (csr)
  );

  assign csr_hist_state  = csr.hist_state;
  assign csr_hist_index  = csr.hist_index;
  assign csr_hist_data   = csr.hist_data;
  assign csr_counters    = csr.counters;
  assign csr_snr_signal  = csr.snr_signal;
  assign csr_snr_error   = csr.snr_error;
  assign csr_snr_db      = csr.snr_db;
  assign csr_snr_windows = csr.snr_windows;

endmodule
