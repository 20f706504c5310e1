// =============================================================================
// dm_monitor_csr_if.sv : monitor settings, commands and readback
// =============================================================================

interface dm_monitor_csr_if;

  import dm_pkg::*;
  import dm_monitor_pkg::*;

  // Settings (unshadowed)
  hist_cfg_t                                    hist_cfg;
  logic        [   SNR_LOG2_W-1:0]              snr_log2;

  // Commands, one-cycle pulses in the access phase
  logic                                         hist_start;
  logic                                         snapshot;
  logic                                         clear;
  logic                                         index_write;
  logic        [   HIST_BIN_W-1:0]              index_data;
  logic                                         data_read;

  // Histogram readback
  hist_state_e                                  hist_state;
  logic        [   HIST_BIN_W-1:0]              hist_index;
  logic        [      COUNT_W-1:0]              hist_data;

  // Snapshot
  logic        [ MON_COUNTERS-1:0][COUNT_W-1:0] counters;
  logic        [    SNR_SUM_W-1:0]              snr_signal;
  logic        [    SNR_SUM_W-1:0]              snr_error;
  logic        [     SNR_DB_W-1:0]              snr_db;
  logic        [SNR_WINDOWS_W-1:0]              snr_windows;

  modport regs(
      output hist_cfg,
      output snr_log2,
      output hist_start,
      output snapshot,
      output clear,
      output index_write,
      output index_data,
      output data_read,
      input hist_state,
      input hist_index,
      input hist_data,
      input counters,
      input snr_signal,
      input snr_error,
      input snr_db,
      input snr_windows
  );

  modport monitor(
      input hist_cfg,
      input snr_log2,
      input hist_start,
      input snapshot,
      input clear,
      input index_write,
      input index_data,
      input data_read,
      output hist_state,
      output hist_index,
      output hist_data,
      output counters,
      output snr_signal,
      output snr_error,
      output snr_db,
      output snr_windows
  );

endinterface
