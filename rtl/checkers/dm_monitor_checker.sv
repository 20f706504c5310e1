// =============================================================================
// dm_monitor_checker.sv : monitor counter, snapshot and histogram assertions
// =============================================================================

module dm_monitor_checker
  import dm_pkg::*;
  import dm_monitor_pkg::*;
#(
    parameter int LANES  = LANE_WIDTH_DEFAULT,
    parameter int STATES = MLSE_STATES
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         clear,
    input logic                                         snapshot,
    input logic                                         hist_start,
    input logic        [ MON_COUNTERS-1:0][COUNT_W-1:0] live,
    input logic        [ MON_COUNTERS-1:0][COUNT_W-1:0] counters,
    input hist_state_e                                  hist_state,
    input hist_state_e                                  hist_shown,
    input logic        [      COUNT_W-1:0]              hist_data,
    input logic                                         hist_write,
    input logic        [  HIST_WORD_W-1:0]              hist_write_addr,
    input logic                                         hist_read,
    input logic        [  HIST_WORD_W-1:0]              hist_read_addr,
    input logic                                         hist_sample,
    input logic                                         hist_forward,
    input logic                                         hist_ready,
    input logic        [$clog2(LANES)-1:0]              hist_position,
    input logic        [$clog2(LANES)-1:0]              snr_position,
    input logic        [    SNR_SUM_W-1:0]              snr_signal,
    input logic        [    SNR_SUM_W-1:0]              snr_error,
    input logic        [     SNR_DB_W-1:0]              snr_db,
    input logic        [SNR_WINDOWS_W-1:0]              snr_windows
);

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [SNR_DB_W-1:0] DB_MAX = {1'b0, {(SNR_DB_W - 1) {1'b1}}};
  localparam logic [SNR_DB_W-1:0] DB_MIN = {1'b1, {(SNR_DB_W - 1) {1'b0}}};

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < MON_COUNTERS; i++) begin : g_counter
    a_counter_rises :
    assert property (disable iff (!rst_n) !clear |=> live[i] >= $past(live[i]))
    else $error("monitor counter %0d went down without a clear", i);

    a_counter_holds_limit :
    assert property (disable iff (!rst_n) !clear && live[i] == COUNT_MAX |=> live[i] == COUNT_MAX)
    else $error("monitor counter %0d left its limit without a clear", i);

    a_counter_clear :
    assert property (disable iff (!rst_n) clear |=> live[i] == '0)
    else $error("monitor counter %0d not cleared", i);
  end

  a_snapshot_copy :
  assert property (disable iff (!rst_n) snapshot |=> counters == $past(live))
  else $error("monitor snapshot differs from the live counters");

  a_snapshot_holds :
  assert property (disable iff (!rst_n) !snapshot |=> $stable(counters))
  else $error("monitor snapshot changed without a command");

  // ---------------------------------------------------------------------------
  // Histogram
  // ---------------------------------------------------------------------------
  a_hist_state_legal :
  assert property (disable iff (!rst_n) hist_state inside {HIST_IDLE, HIST_CLEAR, HIST_COLLECT,
                                                           HIST_FLUSH, HIST_DONE})
  else $error("histogram state out of range");

  a_hist_start :
  assert property (disable iff (!rst_n) hist_start |=> hist_state == HIST_CLEAR)
  else $error("histogram start did not begin the clear sweep");

  a_hist_quiet :
  assert property (disable iff (!rst_n) hist_state inside {HIST_IDLE, HIST_DONE} |-> !hist_write)
  else $error("histogram RAM written while idle or done");

  // The RAM returns an undefined word for a read of the word it writes in
  // the same cycle, so the next cycle must take the forwarded word or drop it.
  a_hist_forward :
  assert property (disable iff (!rst_n)
      hist_read && hist_write && hist_read_addr == hist_write_addr |=>
      !hist_ready && (!hist_sample || hist_forward))
  else $error("histogram used the read of a word being written");

  a_hist_data_done :
  assert property (disable iff (!rst_n) hist_data != '0 |-> hist_shown == HIST_DONE)
  else $error("histogram data shown outside DONE");

  a_hist_position :
  assert property (disable iff (!rst_n) int'(hist_position) < LANES)
  else $error("histogram position out of range");

  // ---------------------------------------------------------------------------
  // SNR estimate
  // ---------------------------------------------------------------------------
  // The eight-state target reaches back two symbols, so positions start at 2
  localparam int SNR_FIRST = (STATES == MLSE_WIDE_STATES) ? 2 : 1;

  a_snr_position :
  assert property (disable iff (!rst_n) int'(snr_position) >= SNR_FIRST && int'(snr_position) < LANES)
  else $error("SNR position out of range");

  a_snr_no_error :
  assert property (disable iff (!rst_n) snr_error == '0 && snr_windows != '0 |-> snr_db == DB_MAX)
  else $error("SNR of a window without error power is not at its upper limit");

  a_snr_no_signal :
  assert property (disable iff (!rst_n) snr_signal == '0 && snr_error != '0 |-> snr_db == DB_MIN)
  else $error("SNR of a window without signal power is not at its lower limit");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  logic at_limit;

  always_comb begin
    at_limit = 1'b0;
    for (int i = 0; i < MON_COUNTERS; i++) begin
      at_limit |= live[i] == COUNT_MAX;
    end
  end

  c_monitor_saturation :
  cover property (disable iff (!rst_n) at_limit && !clear);

endmodule
