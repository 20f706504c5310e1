// =============================================================================
// dm_monitor_counters.sv : saturating event counters and snapshot
// =============================================================================

module dm_monitor_counters
  import dm_pkg::*;
  import dm_monitor_pkg::*;
#(
    parameter int INC_W   = 8,
    parameter int MERGE_W = 3
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  clear,
    input  logic                                  snapshot,
    input  logic                                  vector_seen,
    input  logic                                  mlse_seen,
    input  logic [        INC_W-1:0]              low_rel_count,
    input  logic [        INC_W-1:0]              disagree_count,
    input  logic [      MERGE_W-1:0]              merges,
    input  logic                                  relock,
    input  logic                                  los_event,
    input  logic [    SNR_SUM_W-1:0]              snr_signal,
    input  logic [    SNR_SUM_W-1:0]              snr_error,
    input  logic [     SNR_DB_W-1:0]              snr_db,
    input  logic [SNR_WINDOWS_W-1:0]              snr_windows,
    output logic [ MON_COUNTERS-1:0][COUNT_W-1:0] counters,
    output logic [    SNR_SUM_W-1:0]              snapshot_signal,
    output logic [    SNR_SUM_W-1:0]              snapshot_error,
    output logic [     SNR_DB_W-1:0]              snapshot_db,
    output logic [SNR_WINDOWS_W-1:0]              snapshot_windows
);

  // ---------------------------------------------------------------------------
  // Event inputs
  // ---------------------------------------------------------------------------
  logic [MERGE_W-1:0] merges_q;
  logic               relock_q;
  logic               los_event_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merges_q    <= '0;
      relock_q    <= 1'b0;
      los_event_q <= 1'b0;
    end else begin
      merges_q    <= merges;
      relock_q    <= relock;
      los_event_q <= los_event;
    end
  end

  // ---------------------------------------------------------------------------
  // Increments
  // ---------------------------------------------------------------------------
  logic [MON_COUNTERS-1:0][INC_W-1:0] step;

  assign step[CNT_VECTORS]       = INC_W'(vector_seen);
  assign step[CNT_LOW_REL]       = low_rel_count;
  assign step[CNT_MLSE_VECTORS]  = INC_W'(mlse_seen);
  assign step[CNT_DISAGREE]      = disagree_count;
  assign step[CNT_MERGES]        = INC_W'(merges_q);
  assign step[CNT_RELOCKS]       = INC_W'(relock_q);
  assign step[CNT_LOS_EVENTS]    = INC_W'(los_event_q);

  // ---------------------------------------------------------------------------
  // Live counters
  // ---------------------------------------------------------------------------
  logic [MON_COUNTERS-1:0][COUNT_W-1:0] live_q;

  // A clear in the cycle of an increment wins and the increment is lost.
  for (genvar i = 0; i < MON_COUNTERS; i++) begin : g_counter
    logic [COUNT_W:0] sum;

    assign sum = {1'b0, live_q[i]} + (COUNT_W + 1)'(step[i]);

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        live_q[i] <= '0;
      end else begin
        live_q[i] <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counters         <= '0;
      snapshot_signal  <= '0;
      snapshot_error   <= '0;
      snapshot_db      <= '0;
      snapshot_windows <= '0;
    end else if (snapshot) begin
      counters         <= live_q;
      snapshot_signal  <= snr_signal;
      snapshot_error   <= snr_error;
      snapshot_db      <= snr_db;
      snapshot_windows <= snr_windows;
    end
  end

endmodule
