// =============================================================================
// dm_monitor.sv : histogram, SNR estimate and event counters
// =============================================================================

module dm_monitor
  import dm_pkg::*;
  import dm_monitor_pkg::*;
#(
    parameter  int LANES   = LANE_WIDTH_DEFAULT,
    parameter  int STATES  = MLSE_STATES,
    localparam int MERGE_W = $clog2(LANES / MLSE_BLOCK + 1)
) (
    input logic                                              clk,
    input logic                                              rst_n,
          dm_decision_if.snk                                 early_tap,
          dm_decision_if.snk                                 late_tap,
          dm_target_if.unit                                  target,
    input logic                     [MERGE_W-1:0]            merges,
    input logic                                              relock,
    input logic                                              los_event,
          dm_monitor_csr_if.monitor                          csr
);

  localparam int INC_W = COMPARE_GROUP_W + $clog2(LANES / COMPARE_GROUP);

  // ---------------------------------------------------------------------------
  // Histogram
  // ---------------------------------------------------------------------------
  dm_monitor_hist #(
      .LANES(LANES)
  ) u_hist (
      .clk        (clk),
      .rst_n      (rst_n),
      .early_valid(early_tap.valid),
      .early_y    (early_tap.y),
      .cfg        (csr.hist_cfg),
      .start      (csr.hist_start),
      .index_write(csr.index_write),
      .index_data (csr.index_data),
      .data_read  (csr.data_read),
      .state      (csr.hist_state),
      .index      (csr.hist_index),
      .data       (csr.hist_data)
  );

  // ---------------------------------------------------------------------------
  // SNR estimate
  // ---------------------------------------------------------------------------
  logic [    SNR_SUM_W-1:0] snr_signal;
  logic [    SNR_SUM_W-1:0] snr_error;
  logic [     SNR_DB_W-1:0] snr_db;
  logic [SNR_WINDOWS_W-1:0] snr_windows;

  dm_monitor_snr #(
      .LANES (LANES),
      .STATES(STATES)
  ) u_snr (
      .clk        (clk),
      .rst_n      (rst_n),
      .late_valid (late_tap.valid),
      .late_y     (late_tap.y),
      .late_sym   (late_tap.sym),
      .scale      (target.scale),
      .alpha      (target.alpha),
      .beta       (target.beta),
      .window_log2(csr.snr_log2),
      .signal     (snr_signal),
      .error      (snr_error),
      .db         (snr_db),
      .windows    (snr_windows)
  );

  // ---------------------------------------------------------------------------
  // Symbol comparisons
  // ---------------------------------------------------------------------------
  logic             vector_seen;
  logic             mlse_seen;
  logic [INC_W-1:0] low_rel_count;
  logic [INC_W-1:0] disagree_count;

  dm_monitor_compare #(
      .LANES(LANES)
  ) u_compare (
      .clk           (clk),
      .rst_n         (rst_n),
      .early_valid   (early_tap.valid),
      .early_sym     (early_tap.sym),
      .late_valid    (late_tap.valid),
      .late_mlse     (late_tap.mlse),
      .late_sym      (late_tap.sym),
      .late_rel      (late_tap.rel),
      .vector_seen   (vector_seen),
      .mlse_seen     (mlse_seen),
      .low_rel_count (low_rel_count),
      .disagree_count(disagree_count)
  );

  // ---------------------------------------------------------------------------
  // Counters and snapshot
  // ---------------------------------------------------------------------------
  dm_monitor_counters #(
      .INC_W  (INC_W),
      .MERGE_W(MERGE_W)
  ) u_counters (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (csr.clear),
      .snapshot        (csr.snapshot),
      .vector_seen     (vector_seen),
      .mlse_seen       (mlse_seen),
      .low_rel_count   (low_rel_count),
      .disagree_count  (disagree_count),
      .merges          (merges),
      .relock          (relock),
      .los_event       (los_event),
      .snr_signal      (snr_signal),
      .snr_error       (snr_error),
      .snr_db          (snr_db),
      .snr_windows     (snr_windows),
      .counters        (csr.counters),
      .snapshot_signal (csr.snr_signal),
      .snapshot_error  (csr.snr_error),
      .snapshot_db     (csr.snr_db),
      .snapshot_windows(csr.snr_windows)
  );

  // Early tap flags unused
  logic unused_early;
  assign unused_early = ^{early_tap.mlse, early_tap.rel};

endmodule
