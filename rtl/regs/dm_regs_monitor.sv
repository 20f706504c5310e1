// =============================================================================
// dm_regs_monitor.sv : histogram, SNR and event counter registers
// =============================================================================

module dm_regs_monitor
  import dm_pkg::*;
  import dm_regs_pkg::*;
  import dm_monitor_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   presetn,
    input  logic                  [  MON_REGS-1:0]                 write,
    input  logic                                                   data_read,
    input  logic                  [APB_DATA_W-1:0]                 pwdata,
    input  logic                  [APB_DATA_W-1:0]                 write_mask,
           dm_monitor_csr_if.regs                                  monitor_csr,
    output logic                  [  MON_REGS-1:0][APB_DATA_W-1:0] word
);

  // ---------------------------------------------------------------------------
  // Register selects
  // ---------------------------------------------------------------------------
  localparam int CMD = REG_MON_CMD - MON_FIRST;
  localparam int HIST_CFG = REG_HIST_CFG - MON_FIRST;
  localparam int HIST_POS = REG_HIST_POS - MON_FIRST;
  localparam int HIST_STATUS = REG_HIST_STATUS - MON_FIRST;
  localparam int HIST_INDEX = REG_HIST_INDEX - MON_FIRST;
  localparam int HIST_DATA = REG_HIST_DATA - MON_FIRST;
  localparam int SNR_CFG = REG_SNR_CFG - MON_FIRST;
  localparam int VECTORS = REG_MON_VECTORS - MON_FIRST;
  localparam int LOW_REL = REG_MON_LOW_REL - MON_FIRST;
  localparam int MLSE_VECTORS = REG_MON_MLSE_VECTORS - MON_FIRST;
  localparam int DISAGREE = REG_MON_DISAGREE - MON_FIRST;
  localparam int MERGES = REG_MON_MERGES - MON_FIRST;
  localparam int RELOCKS = REG_MON_RELOCKS - MON_FIRST;
  localparam int LOS_EVENTS = REG_MON_LOS_EVENTS - MON_FIRST;
  localparam int SIGNAL_LO = REG_SNR_SIGNAL_LO - MON_FIRST;
  localparam int SIGNAL_HI = REG_SNR_SIGNAL_HI - MON_FIRST;
  localparam int ERROR_LO = REG_SNR_ERROR_LO - MON_FIRST;
  localparam int ERROR_HI = REG_SNR_ERROR_HI - MON_FIRST;
  localparam int RESULT = REG_SNR_RESULT - MON_FIRST;

  localparam int SUM_HI_W = SNR_SUM_W - APB_DATA_W;

  hist_cfg_t                                  hist_q;
  logic      [SNR_LOG2_W-1:0]                 snr_log2_q;

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------
  logic      [  MON_REGS-1:0][APB_DATA_W-1:0] word_next;

  always_comb begin
    word = '0;

    // Histogram
    word[HIST_CFG][HIST_BASE_LSB+:Y_W] = hist_q.base;
    word[HIST_CFG][HIST_SHIFT_LSB+:HIST_SHIFT_W] = hist_q.shift;
    word[HIST_CFG][HIST_LOG2_LSB+:HIST_LOG2_W] = hist_q.log2;
    word[HIST_POS][HIST_FIRST_LSB+:POSITION_FIELD] = hist_q.first;
    word[HIST_POS][HIST_LAST_LSB+:POSITION_FIELD] = hist_q.last;
    word[HIST_POS][HIST_STRIDE_LSB+:POSITION_FIELD] = hist_q.stride;
    word[HIST_STATUS][$bits(hist_state_e)-1:0] = monitor_csr.hist_state;
    word[HIST_INDEX][HIST_BIN_W-1:0] = monitor_csr.hist_index;
    word[HIST_DATA] = monitor_csr.hist_data;

    // SNR window
    word[SNR_CFG][SNR_LOG2_W-1:0] = snr_log2_q;

    // Snapshot
    word[VECTORS] = monitor_csr.counters[CNT_VECTORS];
    word[LOW_REL] = monitor_csr.counters[CNT_LOW_REL];
    word[MLSE_VECTORS] = monitor_csr.counters[CNT_MLSE_VECTORS];
    word[DISAGREE] = monitor_csr.counters[CNT_DISAGREE];
    word[MERGES] = monitor_csr.counters[CNT_MERGES];
    word[RELOCKS] = monitor_csr.counters[CNT_RELOCKS];
    word[LOS_EVENTS] = monitor_csr.counters[CNT_LOS_EVENTS];
    word[SIGNAL_LO] = monitor_csr.snr_signal[APB_DATA_W-1:0];
    word[SIGNAL_HI][SUM_HI_W-1:0] = monitor_csr.snr_signal[SNR_SUM_W-1:APB_DATA_W];
    word[ERROR_LO] = monitor_csr.snr_error[APB_DATA_W-1:0];
    word[ERROR_HI][SUM_HI_W-1:0] = monitor_csr.snr_error[SNR_SUM_W-1:APB_DATA_W];
    word[RESULT][SNR_DB_LSB+:SNR_DB_W] = monitor_csr.snr_db;
    word[RESULT][SNR_WINDOWS_LSB+:SNR_WINDOWS_W] = monitor_csr.snr_windows;
  end

  always_comb begin
    for (int r = 0; r < MON_REGS; r++) begin
      word_next[r] = (word[r] & ~write_mask) | (pwdata & write_mask);
    end
  end

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!presetn) begin
      hist_q     <= HIST_RESET;
      snr_log2_q <= SNR_LOG2_RESET;
    end else begin
      if (write[HIST_CFG]) begin
        hist_q.base  <= word_next[HIST_CFG][HIST_BASE_LSB+:Y_W];
        hist_q.shift <= word_next[HIST_CFG][HIST_SHIFT_LSB+:HIST_SHIFT_W];
        hist_q.log2  <= word_next[HIST_CFG][HIST_LOG2_LSB+:HIST_LOG2_W];
      end

      if (write[HIST_POS]) begin
        hist_q.first  <= word_next[HIST_POS][HIST_FIRST_LSB+:POSITION_FIELD];
        hist_q.last   <= word_next[HIST_POS][HIST_LAST_LSB+:POSITION_FIELD];
        hist_q.stride <= word_next[HIST_POS][HIST_STRIDE_LSB+:POSITION_FIELD];
      end

      if (write[SNR_CFG]) begin
        snr_log2_q <= word_next[SNR_CFG][SNR_LOG2_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitor settings and commands
  // ---------------------------------------------------------------------------
  assign monitor_csr.hist_cfg    = hist_q;
  assign monitor_csr.snr_log2    = snr_log2_q;
  assign monitor_csr.snapshot    = write[CMD] & pwdata[MON_SNAPSHOT] & write_mask[MON_SNAPSHOT];
  assign monitor_csr.clear       = write[CMD] & pwdata[MON_CLEAR] & write_mask[MON_CLEAR];
  assign monitor_csr.hist_start  = write[CMD] & pwdata[MON_HIST_START] & write_mask[MON_HIST_START];
  assign monitor_csr.index_write = write[HIST_INDEX];
  assign monitor_csr.index_data  = word_next[HIST_INDEX][HIST_BIN_W-1:0];
  assign monitor_csr.data_read   = data_read;

  // Read-only registers never get a write strobe
  logic unused_write;
  assign unused_write = ^{
      write[HIST_STATUS],
      write[HIST_DATA],
      write[VECTORS],
      write[LOW_REL],
      write[MLSE_VECTORS],
      write[DISAGREE],
      write[MERGES],
      write[RELOCKS],
      write[LOS_EVENTS],
      write[SIGNAL_LO],
      write[SIGNAL_HI],
      write[ERROR_LO],
      write[ERROR_HI],
      write[RESULT]
  };

endmodule
