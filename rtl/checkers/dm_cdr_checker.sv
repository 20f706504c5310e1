// =============================================================================
// dm_cdr_checker.sv : clock recovery detector, step and loop checks
// =============================================================================

module dm_cdr_checker
  import dm_pkg::*;
#(
    parameter  int LANES   = LANE_WIDTH_DEFAULT,
    parameter  int STATES  = MLSE_STATES,
    parameter  int SUM_W   = 32,
    localparam int ENTRIES = mlse_entries(STATES)
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    // Taps and target
    input logic                          early_valid,
    input logic [  LANES-1:0][  Y_W-1:0] early_y,
    input logic [  LANES-1:0][SYM_W-1:0] early_sym,
    input logic                          late_valid,
    input logic [  LANES-1:0][  Y_W-1:0] late_y,
    input logic [  LANES-1:0][SYM_W-1:0] late_sym,
    input logic [SCALE_W-1:0]            scale,
    input logic [ENTRIES-1:0][  Y_W-1:0] table_y,

    // Sequencer and settings
    input logic                           seq_active,
    input logic                           seq_acq_start,
    input logic                           seq_cdr_run,
    input logic                           seq_cdr_late,
    input logic                           seq_cdr_hold,
    input logic                           seq_track_gains,
    input logic                           seq_freq_preset,
    input logic     [         FREQ_W-1:0] seq_freq_bin,
    input logic                           seq_rank,
    input cdr_cfg_t                       cdr_cfg,
    input logic     [SEQ_RANK_STEP_W-1:0] rank_step,
    input logic     [           PI_W-1:0] pi_manual,
    input logic                           auto_en,

    // Loop state and outputs
    input logic [CDR_UCOUNT_W-1:0] update_count,
    input logic [         Y_W-1:0] carry_y,
    input logic [       SYM_W-1:0] carry_sym,
    input logic [       SYM_W-1:0] carry_sym_before,
    input logic [     SCALE_W+2:0] carry_expect,
    input logic [       SUM_W-1:0] sum,
    input logic [      FREQ_W-1:0] freq,
    input logic [     PHASE_W-1:0] phase,
    input logic                    phase_enable,
    input logic [        PI_W-1:0] phase_code,
    input logic                    prop_valid,
    input logic [  CDR_PROP_W-1:0] prop
);

  localparam bit WIDE = STATES == MLSE_WIDE_STATES;
  localparam longint FREQ_MAX = (1 << (FREQ_W - 1)) - 1;
  localparam longint FREQ_MIN = -(1 << (FREQ_W - 1));
  localparam longint PROP_MAX = (1 << (CDR_PROP_W - 1)) - 1;
  localparam longint PROP_MIN = -(1 << (CDR_PROP_W - 1));
  localparam longint PHASE_MOD = 1 << PHASE_W;

  // ---------------------------------------------------------------------------
  // Reference arithmetic
  // ---------------------------------------------------------------------------
  function automatic int level_of(input logic [SYM_W-1:0] symbol);
    return 2 * int'(symbol) - 3;
  endfunction

  // Expected value of a symbol after the one or two before it on either tap
  function automatic int expected(input logic late, input logic [SYM_W-1:0] symbol,
                                  input logic [SYM_W-1:0] previous,
                                  input logic [SYM_W-1:0] earlier);
    if (late && WIDE) begin
      return int'(signed'(table_y[16*int'(symbol)+4*int'(previous)+int'(earlier)]));
    end
    if (late) return int'(signed'(table_y[4*int'(symbol)+int'(previous)]));
    return int'(scale) * level_of(symbol);
  endfunction

  function automatic longint round_shift(input longint value, input int shift);
    if (shift == 0) return value;
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint clamp(input longint value, input longint low, input longint high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Start of checking
  // ---------------------------------------------------------------------------
  // Loop state is checked after the first cycle with rst_n low and the phase
  // after the first cycles with both resets low, because the state before them
  // is the random initial state. The flags themselves start at 0, since the
  // simulator may randomize them too.
  logic regs_started;
  logic lane_started;
  logic started;

  initial begin
    regs_started = 1'b0;
    lane_started = 1'b0;
  end

  always @(posedge clk) begin
    if (!presetn) begin
      regs_started <= 1'b1;
    end
    if (!rst_n) begin
      lane_started <= 1'b1;
    end
  end

  assign started = regs_started && lane_started;

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Reference detector
  // ---------------------------------------------------------------------------
  // Written straight from the sum over p, without the regrouping of the RTL.
  logic   tap_valid;
  int     carry_y_ref;
  int     carry_expect_ref;
  int     carry_sym_ref;
  int     carry_before_ref;
  int     last_expect;
  longint detector;

  assign tap_valid = seq_cdr_late ? late_valid : early_valid;

  always_comb begin
    int     y     [-1:LANES-1];
    int     d     [-1:LANES-1];
    int     symbol[-2:LANES-1];
    longint total;

    y[-1]      = carry_y_ref;
    d[-1]      = carry_expect_ref;
    symbol[-2] = carry_before_ref;
    symbol[-1] = carry_sym_ref;
    for (int p = 0; p < LANES; p++) begin
      y[p]      = int'(signed'(seq_cdr_late ? late_y[p] : early_y[p]));
      symbol[p] = seq_cdr_late ? int'(late_sym[p]) : int'(early_sym[p]);
      d[p]      = expected(
          seq_cdr_late, SYM_W'(symbol[p]), SYM_W'(symbol[p-1]), SYM_W'(symbol[p-2])
      );
    end

    total = 0;
    for (int p = 0; p < LANES; p++) begin
      total += longint'(y[p]) * d[p-1] - longint'(y[p-1]) * d[p];
    end
    last_expect = d[LANES-1];

    detector = longint'(signed'(cdr_cfg.offset));
    if (tap_valid) begin
      detector += round_shift(total, CDR_DET_SHIFT);
    end
    if (seq_cdr_hold) begin
      detector = 0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_y_ref      <= 0;
      carry_expect_ref <= 0;
      carry_sym_ref    <= 0;
      carry_before_ref <= 0;
    end else if (tap_valid) begin
      carry_y_ref      <= int'(signed'(seq_cdr_late ? late_y[LANES-1] : early_y[LANES-1]));
      carry_expect_ref <= last_expect;
      carry_sym_ref    <= seq_cdr_late ? int'(late_sym[LANES-1]) : int'(early_sym[LANES-1]);
      carry_before_ref <= seq_cdr_late ? int'(late_sym[LANES-2]) : int'(early_sym[LANES-2]);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference delay, counter and sum
  // ---------------------------------------------------------------------------
  longint delay_line[CDR_DET_LATENCY];
  longint sum_ref;
  longint sum_now;
  int     count_ref;
  int     period;
  logic   edge_ref;

  // N and MAX_STEP of the cycle before
  int     max_step;

  always_ff @(posedge clk) begin
    period   <= 1 << (int'(cdr_cfg.update_log2) > CDR_LOG2_MAX ?
                      CDR_LOG2_MAX : int'(cdr_cfg.update_log2));
    max_step <= int'(cdr_cfg.max_step);
  end

  // Ranking step of the cycle before
  int rank_step_before;

  always_ff @(posedge clk) begin
    rank_step_before <= int'(rank_step);
  end

  assign edge_ref = count_ref % period == period - 1;
  assign sum_now = sum_ref + delay_line[CDR_DET_LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CDR_DET_LATENCY; i++) begin
        delay_line[i] <= 0;
      end
      sum_ref   <= 0;
      count_ref <= 0;
    end else begin
      delay_line[0] <= detector;
      for (int i = 1; i < CDR_DET_LATENCY; i++) begin
        delay_line[i] <= delay_line[i-1];
      end
      sum_ref   <= edge_ref ? 0 : sum_now;
      count_ref <= (count_ref + 1) % (1 << CDR_UCOUNT_W);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference loop
  // ---------------------------------------------------------------------------
  // The update edge decides the update and takes S, the gains, N and MAX_STEP.
  // The write edge one cycle later takes F of its own cycle.
  longint freq_ref;
  longint phase_ref;
  longint freq_next;
  longint step_raw;
  longint step;
  longint prop_ref;
  longint phase_next;
  logic   update_ref;
  logic   pending_ref;
  logic   rank_ref;
  logic   rank_pending_ref;
  int     rank_codes;
  longint pending_sum;
  int     pending_kp;
  int     pending_ki;
  int     pending_period;
  longint pending_limit;

  assign update_ref = rst_n && edge_ref && seq_cdr_run && !cdr_cfg.freeze && !seq_freq_preset &&
      !seq_rank;
  assign rank_ref = rst_n && edge_ref && seq_rank;

  // Gains of the cycle before the update edge
  int kp;
  int ki;

  always_ff @(posedge clk) begin
    kp <= seq_track_gains ? int'(cdr_cfg.kp_trk) : int'(cdr_cfg.kp_acq);
    ki <= seq_track_gains ? int'(cdr_cfg.ki_trk) : int'(cdr_cfg.ki_acq);
  end

  always_ff @(posedge clk) begin
    pending_ref    <= update_ref;
    pending_sum    <= sum_now;
    pending_kp     <= kp;
    pending_ki     <= ki;
    pending_period <= period;
    pending_limit  <= longint'(max_step) << PHASE_FRAC;
  end

  // Ranking moves PH by whole codes at the write edge and leaves F
  always_ff @(posedge clk) begin
    rank_pending_ref <= rank_ref;
    rank_codes       <= rank_step_before < max_step ? rank_step_before : max_step;
  end

  always_comb begin
    freq_next  = clamp(freq_ref + round_shift(pending_sum, pending_ki), FREQ_MIN, FREQ_MAX);
    prop_ref   = round_shift(pending_sum, pending_kp);
    step_raw   = prop_ref + longint'(pending_period) * freq_next;
    step       = clamp(step_raw, -pending_limit, pending_limit);
    phase_next = (phase_ref + step + PHASE_MOD) % PHASE_MOD;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !seq_active || seq_acq_start) begin
      freq_ref <= 0;
    end else if (seq_freq_preset) begin
      freq_ref <= longint'(signed'(seq_freq_bin));
    end else if (pending_ref) begin
      freq_ref <= freq_next;
    end

    if (!presetn) begin
      phase_ref <= 0;
    end else if (!seq_active) begin
      phase_ref <= longint'(pi_manual) << PHASE_FRAC;
    end else if (rst_n && pending_ref) begin
      phase_ref <= phase_next;
    end else if (rst_n && rank_pending_ref) begin
      phase_ref <= (phase_ref + (longint'(rank_codes) << PHASE_FRAC)) % PHASE_MOD;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase code steps
  // ---------------------------------------------------------------------------
  logic        [PI_W-1:0] code_q;
  logic signed [PI_W-1:0] code_step;
  int                     code_distance;

  always_ff @(posedge clk) begin
    code_q <= phase_code;
  end

  assign code_step     = signed'(phase_code - code_q);
  assign code_distance = code_step < 0 ? -int'(code_step) : int'(code_step);

  // PH moves only at a write edge, so the bound is the MAX_STEP that the
  // update edge before it took, in ranking as in an update.
  int written_limit;

  always_ff @(posedge clk) begin
    written_limit <= int'(pending_limit >> PHASE_FRAC);
  end

  a_step_bound :
  assert property (disable iff (!started || !presetn) phase_enable && seq_active && $past(
      phase_enable
  ) && $past(
      seq_active
  ) && $past(
      presetn
  ) |-> code_distance <= written_limit)
  else $error("phase code stepped %0d, more than MAX_STEP %0d", code_step, written_limit);

  // Ranking steps
  logic   rank_written;
  int     rank_written_codes;
  longint rank_freq_before;

  always_ff @(posedge clk) begin
    rank_written       <= rst_n && presetn && rank_pending_ref && seq_active && !seq_acq_start &&
        !seq_freq_preset;
    rank_written_codes <= rank_codes;
    rank_freq_before   <= longint'(signed'(freq));
  end

  a_rank_step :
  assert property (disable iff (!started || !presetn) rank_written |-> int'(code_step) ==
                   rank_written_codes && rank_written_codes <= written_limit &&
                   longint'(signed'(freq)) == rank_freq_before)
  else $error("ranking step of %0d codes, expected %0d", code_step, rank_written_codes);

  a_rank_no_update :
  assert property (disable iff (!lane_started) seq_rank && edge_ref |=> !prop_valid);

  a_code_integer :
  assert property (disable iff (!started) phase_code == phase[PHASE_W-1:PHASE_FRAC]);

  a_enable_follows :
  assert property (disable iff (!started) phase_enable == auto_en);

  a_disabled_load :
  assert property (disable iff (!started || !presetn) !seq_active |=> phase == {$past(
      pi_manual
  ), PHASE_FRAC'(0)} && freq == '0)
  else $error("disabled loop did not load PI_MANUAL and clear F");

  // ---------------------------------------------------------------------------
  // Counter, sum and loop state
  // ---------------------------------------------------------------------------
  a_count_reset :
  assert property (!rst_n |=> update_count == '0);

  a_count_follows :
  assert property (disable iff (!lane_started) int'(update_count) == count_ref);

  // The RTL takes the carried values one stage after the tap
  logic carry_compare;
  int   carry_y_delayed;
  int   carry_sym_delayed;
  int   carry_expect_delayed;

  always_ff @(posedge clk) begin
    carry_compare        <= rst_n;
    carry_y_delayed      <= carry_y_ref;
    carry_sym_delayed    <= carry_sym_ref;
    carry_expect_delayed <= carry_expect_ref;
  end

  a_carry_follows :
  assert property (disable iff (!lane_started || !rst_n) carry_compare |->
                   int'(signed'(carry_y)) == carry_y_delayed &&
                   int'(carry_sym) == carry_sym_delayed &&
                   int'(signed'(carry_expect)) == carry_expect_delayed)
  else
    $error(
        "carried y, symbol and d %0d %0d %0d, expected %0d %0d %0d",
        signed'(carry_y),
        carry_sym,
        signed'(carry_expect),
        carry_y_delayed,
        carry_sym_delayed,
        carry_expect_delayed
    );

  // A four-state build carries no second last symbol and drives it at 0
  if (WIDE) begin : g_carry_second
    int carry_before_delayed;

    always_ff @(posedge clk) begin
      carry_before_delayed <= carry_before_ref;
    end

    a_carry_second_follows :
    assert property (disable iff (!lane_started || !rst_n) carry_compare |->
                     int'(carry_sym_before) == carry_before_delayed)
    else
      $error(
          "carried second last symbol %0d, expected %0d", carry_sym_before, carry_before_delayed
      );
  end else begin : g_carry_last_only
    a_carry_second_zero :
    assert property (carry_sym_before == '0);
  end

  a_sum_follows :
  assert property (disable iff (!lane_started || !rst_n) longint'(signed'(sum)) == sum_now)
  else $error("detector sum %0d, expected %0d", signed'(sum), sum_now);

  a_freq_follows :
  assert property (disable iff (!lane_started) longint'(signed'(freq)) == freq_ref)
  else $error("F is %0d, expected %0d", signed'(freq), freq_ref);

  a_phase_follows :
  assert property (disable iff (!started) longint'(phase) == phase_ref)
  else $error("PH is %0d, expected %0d", phase, phase_ref);

  a_prop_valid :
  assert property (disable iff (!lane_started) prop_valid == pending_ref);

  a_prop_value :
  assert property (disable iff (!lane_started) prop_valid |-> longint'(signed'(prop)) == clamp(
      prop_ref, PROP_MIN, PROP_MAX
  ))
  else $error("P toward the lock test %0d, expected %0d", signed'(prop), prop_ref);

  a_outputs_known :
  assert property (disable iff (!started) !$isunknown(
      {freq, phase, phase_enable, phase_code, prop_valid}
  ));

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_update :
  cover property (disable iff (!started) update_ref);

  c_update_clamped :
  cover property (disable iff (!started) pending_ref && step != step_raw);

  c_preset_on_write_edge :
  cover property (disable iff (!started) pending_ref && seq_freq_preset);

  c_code_wrap :
  cover property (disable iff (!started) seq_active && $past(
      seq_active
  ) && (code_step < 0) != (phase_code < code_q));

  c_freeze_on_update_edge :
  cover property (disable iff (!started) rst_n && edge_ref && seq_cdr_run && cdr_cfg.freeze);

  c_preset_on_update_edge :
  cover property (disable iff (!started) rst_n && edge_ref && seq_cdr_run && seq_freq_preset);

  c_rank_step :
  cover property (disable iff (!started) rank_written && rank_written_codes != 0);

  c_rank_step_clamped :
  cover property (disable iff (!started) rank_ref && rank_step_before > max_step);

  c_late_carry :
  cover property (disable iff (!started) seq_cdr_late && late_valid && carry_sym_ref != 0);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  // A step is below half the code range, so a code that moves the other way
  // round than its step has wrapped.
  c_code_wrap_up :
  cover property (disable iff (!started) seq_active && $past(
      seq_active
  ) && code_step > 0 && phase_code < code_q);

  c_code_wrap_down :
  cover property (disable iff (!started) seq_active && $past(
      seq_active
  ) && code_step < 0 && phase_code > code_q);

  c_rst_n_alone :
  cover property (disable iff (!started) presetn && $past(
      presetn && rst_n && early_valid
  ) && !rst_n);

  c_presetn_alone :
  cover property (disable iff (!started) rst_n && $past(
      presetn && rst_n && early_valid
  ) && !presetn);

endmodule
