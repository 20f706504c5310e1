// =============================================================================
// dm_seq_lock.sv : lock test window counts of unreliable symbols
// =============================================================================

module dm_seq_lock
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           dm_decision_if.snk                    early_tap,
           dm_decision_if.snk                    late_tap,
    input  logic                                 tap_late,
    input  logic                                 clear,
    input  logic                                 window_end,
    input  logic              [SEQ_THRESH_W-1:0] thresh,
    input  logic                                 prop_valid,
    input  logic              [  CDR_PROP_W-1:0] prop,
    input  logic              [ SEQ_DRIFT_W-1:0] drift,
    output logic                                 good
);

  localparam int UNRELIABLE_W = $clog2(SEQ_LOCK_POSITIONS + 1);
  localparam int SUM_W = SEQ_THRESH_W + 1;
  localparam logic [SUM_W-1:0] SUM_MAX = '1;

  // A window spans at most 2**15 cycles, whatever WIN_LOG2 does in between,
  // so the drift sum of one P per cycle is exact in this width
  localparam int DRIFT_SUM_W = CDR_PROP_W + SEQ_TIMER_W;
  localparam int DRIFT_FRAC = PHASE_FRAC;

  // Only positions 0 to 31 and the valid bits take part in the test
  logic unused_taps;
  assign unused_taps = ^{early_tap.mlse, early_tap.y, early_tap.sym, late_tap.mlse, late_tap.y, late_tap.sym};

  if (LANES > SEQ_LOCK_POSITIONS) begin : g_upper
    logic unused_upper;
    assign unused_upper = ^{
        early_tap.rel[LANES-1:SEQ_LOCK_POSITIONS], late_tap.rel[LANES-1:SEQ_LOCK_POSITIONS]
    };
  end

  // ---------------------------------------------------------------------------
  // Unreliable positions of the selected tap
  // ---------------------------------------------------------------------------
  logic                          tap_valid;
  logic [SEQ_LOCK_POSITIONS-1:0] tap_rel;
  logic [      UNRELIABLE_W-1:0] unreliable;
  logic [      UNRELIABLE_W-1:0] count_q;

  assign tap_valid = tap_late ? late_tap.valid : early_tap.valid;
  assign tap_rel   = tap_late ? late_tap.rel[SEQ_LOCK_POSITIONS-1:0] :
                                early_tap.rel[SEQ_LOCK_POSITIONS-1:0];

  always_comb begin
    unreliable = '0;
    for (int p = 0; p < SEQ_LOCK_POSITIONS; p++) begin
      unreliable += UNRELIABLE_W'(!tap_rel[p]);
    end
    if (!tap_valid) begin
      unreliable = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= unreliable;
    end
  end

  // ---------------------------------------------------------------------------
  // Window sum
  // ---------------------------------------------------------------------------
  // The sum saturates one bit above the threshold, which keeps the compare
  // exact for a window of any length.
  logic [SUM_W-1:0] sum_q;
  logic [  SUM_W:0] total_wide;
  logic [SUM_W-1:0] total;
  logic             count_good;

  assign total_wide = {1'b0, sum_q} + (SUM_W + 1)'(count_q);
  assign total      = total_wide[SUM_W] ? SUM_MAX : total_wide[SUM_W-1:0];
  assign count_good = total <= SUM_W'(thresh);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else if (clear || window_end) begin
      sum_q <= '0;
    end else begin
      sum_q <= total;
    end
  end

  // ---------------------------------------------------------------------------
  // Drift sum
  // ---------------------------------------------------------------------------
  // The P of an update made at the edge ending this cycle belongs to the
  // window of this cycle, so it joins the sum before the compare.
  logic signed [DRIFT_SUM_W-1:0] drift_sum_q;
  logic signed [DRIFT_SUM_W-1:0] drift_total;
  logic signed [DRIFT_SUM_W-1:0] drift_limit;
  logic                          drift_good;

  assign drift_total = drift_sum_q + (prop_valid ? DRIFT_SUM_W'(signed'(prop)) : '0);
  assign drift_limit = signed'(DRIFT_SUM_W'(drift) << DRIFT_FRAC);
  assign drift_good  = (drift_total <= drift_limit) && (drift_total >= -drift_limit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drift_sum_q <= '0;
    end else if (clear || window_end) begin
      drift_sum_q <= '0;
    end else begin
      drift_sum_q <= drift_total;
    end
  end

  assign good = count_good && drift_good;

endmodule
