// =============================================================================
// dm_seq_checker.sv : link sequencer state, bound and control checks
// =============================================================================

module dm_seq_checker
  import dm_pkg::*;
#(
    parameter int STATES = MLSE_STATES
) (
    input logic                                                                   clk,
    input logic                                                                   rst_n,
    input logic                                                                   lane_en,
    input logic                                                                   los,
    input seq_cfg_t                                                               cfg,
    input logic          [                  ADAPT_GEAR_W-1:0]                     gear_time,
    input coef_owner_e                                                            owner,
    input logic                                                                   relock_cmd,
    input seq_state_e                                                             state,
    input logic                                                                   active,
    input logic                                                                   locked,
    input logic                                                                   acq_start,
    input logic                                                                   cdr_run,
    input logic                                                                   cdr_late,
    input logic                                                                   track_gains,
    input logic                                                                   adapt_allow,
    input logic                                                                   mlse_mode,
    input logic                                                                   mlse_en,
    input logic                                                                   path_mlse,
    input logic                                                                   freq_preset,
    input logic          [                        FREQ_W-1:0]                     freq_bin,
    input logic                                                                   adapt_enable,
    input logic                                                                   seq_preset,
    input logic                                                                   seq_shadow,
    input logic                                                                   seq_init,
    input relock_cause_e                                                          cause,
    input logic          [                    SEQ_BINS_W-1:0]                     bin,
    input logic          [                       COUNT_W-1:0]                     relocks,
    input logic          [                       COUNT_W-1:0]                     lock_time,
    input logic                                                                   relock,
    input logic                                                                   rank,
    input logic                                                                   hold,
    input logic                                                                   csr_hold,
    input logic          [                PRESET_INDEX_W-1:0]                     seq_index,
    input logic          [                PRESET_INDEX_W-1:0]                     preset,
    input logic          [                PRESET_INDEX_W-1:0]                     last,
    input logic                                                                   last_valid,
    input logic          [                       PRESETS-1:0][PRESET_INDEX_W-1:0] order,
    input logic          [                       PRESETS-1:0][   SEQ_SCORE_W-1:0] score,
    input logic          [                PRESET_INDEX_W-1:0]                     position,
    input logic                                                                   early,
    input logic          [                 SEQ_WINDOWS_W-1:0]                     windows,
    input logic          [                    SEQ_THRESH_W:0]                     running,
    input logic          [$clog2(SEQ_LOCK_POSITIONS + 1)-1:0]                     unreliable,
    input logic                                                                   tap_late,
    input logic signed   [                        BETA_W-1:0]                     lock_beta
);

  // ---------------------------------------------------------------------------
  // Start of checking
  // ---------------------------------------------------------------------------
  // Checks start after the first cycle with rst_n low, because the state
  // before it is the random initial state. The flag itself starts at 0.
  logic started;

  initial begin
    started = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!started);

  logic run;
  assign run = rst_n && cfg.auto_en && lane_en;

  // ---------------------------------------------------------------------------
  // States and transitions
  // ---------------------------------------------------------------------------
  function automatic logic allowed(input seq_state_e from, input seq_state_e to);
    if (to == from || to == SEQ_DISABLED) return 1'b1;
    case (from)
      SEQ_DISABLED:    return to == SEQ_WAIT_SIGNAL;
      SEQ_WAIT_SIGNAL: return to inside {SEQ_RANK, SEQ_FREQ_SEARCH};
      SEQ_RANK:        return to inside {SEQ_WAIT_SIGNAL, SEQ_FREQ_SEARCH};
      SEQ_FREQ_SEARCH: return to inside {SEQ_WAIT_SIGNAL, SEQ_PHASE_LOCK};
      SEQ_PHASE_LOCK:  return to inside {SEQ_WAIT_SIGNAL, SEQ_TRAIN};
      SEQ_TRAIN:       return to inside {SEQ_WAIT_SIGNAL, SEQ_MLSE_ENABLE, SEQ_LOCKED};
      SEQ_MLSE_ENABLE: return to inside {SEQ_WAIT_SIGNAL, SEQ_LOCKED};
      SEQ_LOCKED:      return to == SEQ_WAIT_SIGNAL;
      default:         return 1'b0;
    endcase
  endfunction

  a_state_legal :
  assert property (state inside {SEQ_DISABLED, SEQ_WAIT_SIGNAL, SEQ_RANK, SEQ_FREQ_SEARCH,
                                 SEQ_PHASE_LOCK, SEQ_TRAIN, SEQ_MLSE_ENABLE, SEQ_LOCKED});

  a_transition_listed :
  assert property (##1 allowed($past(state), state));

  a_disabled_after_stop :
  assert property (!run |=> state == SEQ_DISABLED);

  a_start_from_disabled :
  assert property (run && state == SEQ_DISABLED |=> state == SEQ_WAIT_SIGNAL);

  a_training_route :
  assert property (state == SEQ_TRAIN ##1 state inside {SEQ_MLSE_ENABLE, SEQ_LOCKED}
                   |-> (state == SEQ_MLSE_ENABLE) == $past(
      cfg.mlse
  ));

  a_relock_enters_wait :
  assert property (relock |-> state == SEQ_WAIT_SIGNAL && acq_start && $past(run));

  a_relock_counted :
  assert property (##1 relock && $past(relocks) != '1 |-> relocks == $past(relocks) + 1'b1);

  a_relock_cause :
  assert property (relock |-> cause != CAUSE_NONE);

  a_los_cause :
  assert property (##1 relock && $past(
      los && state inside {SEQ_RANK, SEQ_FREQ_SEARCH, SEQ_PHASE_LOCK, SEQ_TRAIN, SEQ_MLSE_ENABLE,
                           SEQ_LOCKED}
  ) |-> cause == CAUSE_LOS);

  // ---------------------------------------------------------------------------
  // Bounds on the transient states
  // ---------------------------------------------------------------------------
  // The count restarts at every state entry and at every settings change,
  // because the bound is taken from the settings in force.
  localparam int STAY_W = 40;

  seq_state_e              state_last;
  seq_cfg_t                cfg_last;
  logic       [STAY_W-1:0] stay_last;
  logic       [STAY_W-1:0] stay;
  logic       [STAY_W-1:0] window;
  logic       [STAY_W-1:0] presets_used;
  logic       [STAY_W-1:0] slot_length;
  logic       [       5:0] slot_log2;
  logic       [STAY_W-1:0] rank_bound;
  logic       [STAY_W-1:0] search_bound;
  logic       [STAY_W-1:0] gear_length;
  logic       [STAY_W-1:0] bound;

  function automatic logic [STAY_W-1:0] one_if_zero(input logic [SEQ_WINDOWS_W-1:0] count);
    return (count == '0) ? STAY_W'(1) : STAY_W'(count);
  endfunction

  always_ff @(posedge clk) begin
    state_last <= state;
    cfg_last   <= cfg;
    stay_last  <= stay;
  end

  always_comb begin
    if (state != state_last || acq_start || cfg != cfg_last) begin
      stay = '0;
    end else if (stay_last == '1) begin
      stay = stay_last;
    end else begin
      stay = stay_last + 1'b1;
    end
  end

  // The gear term is the count the engine loaded in the first cycle of MLSE
  // mode, none under host ownership, because GEAR_TIME can be written while
  // the gear runs. The live field stands in before the load.
  logic                    mlse_mode_last;
  logic                    gear_load;
  logic [ADAPT_GEAR_W-1:0] gear_loading;
  logic [ADAPT_GEAR_W-1:0] gear_loaded;

  always_ff @(posedge clk) begin
    mlse_mode_last <= rst_n && mlse_mode;
    if (gear_load) begin
      gear_loaded <= gear_loading;
    end
  end

  assign gear_load    = rst_n && mlse_mode && !mlse_mode_last;
  assign gear_loading = (owner == OWNER_ADAPT) ? gear_time : '0;

  always_comb begin
    if (state != SEQ_MLSE_ENABLE) begin
      gear_length = STAY_W'(gear_time) << ADAPT_GEAR_UNIT;
    end else if (gear_load) begin
      gear_length = STAY_W'(gear_loading) << ADAPT_GEAR_UNIT;
    end else begin
      gear_length = STAY_W'(gear_loaded) << ADAPT_GEAR_UNIT;
    end
  end

  // Bounds from the settings
  always_comb begin
    window = STAY_W'(1) << ((cfg.win_log2 < SEQ_WIN_W'(SEQ_WIN_MIN)) ? SEQ_WIN_W'(SEQ_WIN_MIN) : cfg.win_log2);
    if (cfg.rank_count == '0) begin
      presets_used = STAY_W'(1);
    end else if (cfg.rank_count > SEQ_RANK_COUNT_W'(PRESETS)) begin
      presets_used = STAY_W'(PRESETS);
    end else begin
      presets_used = STAY_W'(cfg.rank_count);
    end
    if (cfg.rank_log2 < SEQ_RANK_LOG2_W'(SEQ_RANK_MIN)) begin
      slot_log2 = 6'(SEQ_RANK_MIN + 1);
    end else if (cfg.rank_log2 > SEQ_RANK_LOG2_W'(SEQ_RANK_MAX)) begin
      slot_log2 = 6'(SEQ_RANK_MAX + 1);
    end else begin
      slot_log2 = 6'(cfg.rank_log2) + 1'b1;
    end
    slot_length = STAY_W'(1) << slot_log2;
    rank_bound = presets_used * slot_length;
    search_bound = presets_used * ((cfg.bin_count == '0) ? STAY_W'(1) : STAY_W'(cfg.bin_count)) *
                   one_if_zero(cfg.dwell) * window;
    case (state)
      SEQ_RANK: bound = rank_bound;
      SEQ_FREQ_SEARCH: bound = search_bound;
      SEQ_PHASE_LOCK: bound = one_if_zero(cfg.phase_timeout) * window;
      SEQ_TRAIN: bound = one_if_zero(cfg.train) * window;
      SEQ_MLSE_ENABLE:
      bound = STAY_W'(SEQ_MLSE_FILL) + one_if_zero(cfg.mlse_windows) * window + gear_length +
          window;
      default: bound = '1;
    endcase
  end

  a_transient_bound :
  assert property (state inside {SEQ_RANK, SEQ_FREQ_SEARCH, SEQ_PHASE_LOCK, SEQ_TRAIN,
                                 SEQ_MLSE_ENABLE} |-> stay < bound);

  a_wait_left :
  assert property (state == SEQ_WAIT_SIGNAL && !los |=> state != SEQ_WAIT_SIGNAL || acq_start);

  // ---------------------------------------------------------------------------
  // Controls
  // ---------------------------------------------------------------------------
  a_active :
  assert property (active == (state != SEQ_DISABLED));

  a_locked_only_in_locked :
  assert property (locked == (state == SEQ_LOCKED));

  a_acq_start_first_wait :
  assert property (##1 acq_start == (state == SEQ_WAIT_SIGNAL && ($past(
      state
  ) != SEQ_WAIT_SIGNAL || $past(
      relock_cmd
  ))));

  a_preset_at_acq_start :
  assert property (acq_start |-> seq_preset && seq_index == (last_valid ? last : '0));

  a_preset_search_start :
  assert property (freq_preset && bin == '0 |-> seq_preset && seq_index == order[position]);

  a_adapt_enable :
  assert property (adapt_enable == adapt_allow);

  a_adapt_allow :
  assert property (adapt_allow ==
                   (state inside {SEQ_DISABLED, SEQ_TRAIN, SEQ_MLSE_ENABLE, SEQ_LOCKED}));

  a_cdr_run :
  assert property (cdr_run == (state inside {SEQ_FREQ_SEARCH, SEQ_PHASE_LOCK, SEQ_TRAIN,
                                             SEQ_MLSE_ENABLE, SEQ_LOCKED}));

  a_gains :
  assert property (track_gains == (state inside {SEQ_TRAIN, SEQ_MLSE_ENABLE, SEQ_LOCKED}));

  a_late_tap_with_path :
  assert property (cdr_late == path_mlse && (!path_mlse || mlse_en));

  a_mlse_mode :
  assert property (active |-> mlse_mode == mlse_en);

  a_mlse_states :
  assert property (mlse_en |-> state inside {SEQ_MLSE_ENABLE, SEQ_LOCKED});

  // The level table is initialised in the first cycle of MLSE enable, or under
  // host ownership once the shadow set committed there reaches the FFE output
  localparam int SET_AT_FFE = APPLY_DELAY + INGRESS_LATENCY + FFE_LATENCY;

  logic [SET_AT_FFE-1:0] shadow_seen;

  always @(posedge clk) begin
    shadow_seen <= {shadow_seen[SET_AT_FFE-2:0], seq_shadow};
  end

  a_mlse_start :
  assert property (seq_init |-> state == SEQ_MLSE_ENABLE && !path_mlse && ($past(
      state
  ) == SEQ_TRAIN || shadow_seen[SET_AT_FFE-1]));

  a_shadow_then_init :
  assert property (seq_shadow |-> !seq_init ##SET_AT_FFE
                   (seq_init || !rst_n || state != SEQ_MLSE_ENABLE));

  a_path_after_fill :
  assert property (seq_init && $past(
      state
  ) == SEQ_TRAIN |-> !path_mlse [* SEQ_MLSE_FILL] ##1 (path_mlse || state != SEQ_MLSE_ENABLE));

  a_preset_in_search :
  assert property (freq_preset |-> state == SEQ_FREQ_SEARCH);

  a_preset_first_bin :
  assert property (freq_preset && $past(state) != SEQ_FREQ_SEARCH |-> bin == '0 && freq_bin == '0);

  // ---------------------------------------------------------------------------
  // Bank hold and preset loads
  // ---------------------------------------------------------------------------
  a_hold_states :
  assert property (hold == (state inside {SEQ_WAIT_SIGNAL, SEQ_RANK, SEQ_FREQ_SEARCH,
                                          SEQ_PHASE_LOCK, SEQ_TRAIN}));

  a_hold_status :
  assert property (csr_hold == hold);

  a_preset_in_hold :
  assert property (seq_preset |-> hold);

  a_preset_in_use :
  assert property (seq_preset && rst_n |=> preset == $past(seq_index));

  a_preset_kept :
  assert property (!seq_preset && rst_n |=> $stable(preset));

  // Values of the cycle before
  logic                                       rst_n_last;
  logic [PRESET_INDEX_W-1:0]                  preset_last;
  logic [       PRESETS-1:0][SEQ_SCORE_W-1:0] score_last;
  logic                                       lock_entered;

  always_ff @(posedge clk) begin
    rst_n_last  <= rst_n;
    preset_last <= preset;
    score_last  <= score;
  end

  assign lock_entered = state == SEQ_LOCKED && state_last != SEQ_LOCKED;

  a_last_on_lock :
  assert property (lock_entered |-> last_valid && last == preset_last);

  a_last_kept :
  assert property (!lock_entered && rst_n_last |-> $stable(last) && $stable(last_valid));

  // ---------------------------------------------------------------------------
  // Ranking
  // ---------------------------------------------------------------------------
  // Slot timing is checked from the first cycle of ranking for as long as
  // the settings stay as they were there
  logic [STAY_W-1:0] rank_time;
  logic              rank_steady_q;
  logic              rank_steady;
  logic [STAY_W-1:0] rank_slot;
  logic [STAY_W-1:0] rank_offset;

  always_ff @(posedge clk) begin
    if (state != SEQ_RANK) begin
      rank_time <= '0;
      rank_steady_q <= 1'b1;
    end else begin
      rank_time <= rank_time + 1'b1;
      rank_steady_q <= rank_steady;
    end
  end

  assign rank_steady = rank_steady_q && (state_last != SEQ_RANK || cfg == cfg_last);
  assign rank_slot   = rank_time >> slot_log2;
  assign rank_offset = rank_time & (slot_length - 1'b1);

  a_rank_output :
  assert property (rank == (state == SEQ_RANK));

  a_rank_entry_scores_clear :
  assert property (state == SEQ_RANK && state_last != SEQ_RANK |-> score == '0);

  a_rank_slot_load :
  assert property (state == SEQ_RANK && rank_steady |->
                   seq_preset == (rank_offset == '0 && rank_slot < presets_used) &&
                   (!seq_preset || STAY_W'(seq_index) == rank_slot));

  a_rank_length :
  assert property (state == SEQ_RANK && rank_steady && rank_time == rank_bound - 1'b1 &&
                   run && !los && !relock_cmd |=> state == SEQ_FREQ_SEARCH);

  function automatic logic [PRESETS-1:0][SEQ_SCORE_W-1:0] score_after(
      input logic [PRESETS-1:0][SEQ_SCORE_W-1:0] previous, input logic add,
      input logic [PRESET_INDEX_W-1:0] index,
      input logic [$clog2(SEQ_LOCK_POSITIONS + 1)-1:0] count);
    logic [PRESETS-1:0][SEQ_SCORE_W-1:0] updated;
    logic [SEQ_SCORE_W:0] sum;
    updated = previous;
    sum = (SEQ_SCORE_W + 1)'(previous[index]) + (SEQ_SCORE_W + 1)'(count);
    if (add) begin
      updated[index] = sum[SEQ_SCORE_W] ? '1 : sum[SEQ_SCORE_W-1:0];
    end
    return updated;
  endfunction

  logic [PRESETS-1:0][SEQ_SCORE_W-1:0] score_next;

  assign score_next = score_after(
      score,
      rank_offset >= slot_length >> 1 && rank_slot < presets_used,
      PRESET_INDEX_W'(rank_slot),
      unreliable
  );

  a_rank_score_add :
  assert property (state == SEQ_RANK && rank_steady && rst_n |=> score == $past(score_next));

  a_scores_outside_rank :
  assert property (state != SEQ_RANK && state_last != SEQ_RANK && rst_n_last |->
                   score == score_last);

  // A score never drops while it accumulates, because it saturates
  for (genvar i = 0; i < PRESETS; i++) begin : g_score
    a_score_saturates :
    assert property (state == SEQ_RANK && state_last == SEQ_RANK |-> score[i] >= score_last[i]);
  end

  // Order
  function automatic logic permutation(input logic [PRESETS-1:0][PRESET_INDEX_W-1:0] list);
    logic [PRESETS-1:0] seen;
    seen = '0;
    for (int k = 0; k < PRESETS; k++) begin
      seen[list[k]] = 1'b1;
    end
    return seen == '1;
  endfunction

  // The order is formed with the COUNT of the last ranking cycle, which a
  // write can change in the first cycle of the search
  logic [STAY_W-1:0] presets_used_last;

  always_ff @(posedge clk) begin
    presets_used_last <= presets_used;
  end

  // Ranked presets by score, the others behind them by index
  function automatic logic in_order(input logic [PRESET_INDEX_W-1:0] ahead,
                                    input logic [PRESET_INDEX_W-1:0] behind);
    logic ahead_ranked;
    logic behind_ranked;
    ahead_ranked  = STAY_W'(ahead) < presets_used_last;
    behind_ranked = STAY_W'(behind) < presets_used_last;
    if (ahead_ranked && behind_ranked) begin
      return score[ahead] < score[behind] || (score[ahead] == score[behind] && ahead < behind);
    end
    if (ahead_ranked || behind_ranked) begin
      return ahead_ranked;
    end
    return ahead < behind;
  endfunction

  logic rank_left;

  assign rank_left = state == SEQ_FREQ_SEARCH && state_last == SEQ_RANK;

  a_order_permutation :
  assert property (rank_left |-> permutation(order));

  a_order_last_first :
  assert property (rank_left && last_valid |-> order[0] == last);

  a_order_front_sorted :
  assert property (rank_left && !last_valid |-> in_order(order[0], order[1]));

  for (genvar k = 1; k < PRESETS - 1; k++) begin : g_order
    a_order_sorted :
    assert property (rank_left |-> in_order(order[k], order[k+1]));
  end

  // A search entered without a ranking runs preset 0 alone
  logic rank_skipped;

  assign rank_skipped = state == SEQ_FREQ_SEARCH && state_last == SEQ_WAIT_SIGNAL;

  a_order_cleared :
  assert property (rank_skipped |-> order == '0);

  a_order_kept :
  assert property (!rank_left && !rank_skipped && rst_n_last |-> $stable(order));

  // ---------------------------------------------------------------------------
  // Lock test target
  // ---------------------------------------------------------------------------
  // B' is the beta of the loops on the late tap and 0 on the early tap, and
  // the four-state build has no beta at all.
  if (STATES == MLSE_WIDE_STATES) begin : g_lock_beta
    a_lock_beta_early :
    assert property (disable iff (!started) !tap_late |-> lock_beta == '0);
  end else begin : g_no_lock_beta
    logic unused_tap;

    assign unused_tap = tap_late;

    a_lock_beta_zero :
    assert property (disable iff (!started) lock_beta == '0);
  end

  // ---------------------------------------------------------------------------
  // Early fail
  // ---------------------------------------------------------------------------
  a_early_in_search :
  assert property (early |-> state == SEQ_FREQ_SEARCH && cfg.early_thresh != '0 &&
                   windows >= cfg.early_start && running > (SEQ_THRESH_W + 1)'(cfg.early_thresh));

  a_early_ends_bin :
  assert property (early && run && !los && !relock_cmd |=>
                   freq_preset || (relock && cause == CAUSE_SEARCH));

  // ---------------------------------------------------------------------------
  // Known values
  // ---------------------------------------------------------------------------
  a_outputs_known :
  assert property (!$isunknown(
      {
        state,
        active,
        locked,
        acq_start,
        cdr_run,
        cdr_late,
        track_gains,
        adapt_allow,
        mlse_mode,
        mlse_en,
        path_mlse,
        freq_preset,
        freq_bin,
        adapt_enable,
        seq_preset,
        seq_shadow,
        seq_init,
        cause,
        bin,
        relocks,
        lock_time,
        relock,
        rank,
        hold,
        seq_index,
        preset,
        last,
        last_valid,
        order,
        score
      }
  ));

  // ---------------------------------------------------------------------------
  // Bound on the acquisition
  // ---------------------------------------------------------------------------
  // From the first cycle after wait for signal the sequencer reaches locked or
  // relocks within the sum of the transient bounds. The count restarts at a
  // settings change, like the state count above.
  logic              transient;
  logic [STAY_W-1:0] acquire_last;
  logic [STAY_W-1:0] acquire;
  logic [STAY_W-1:0] acquire_bound;

  assign transient = state inside {SEQ_RANK, SEQ_FREQ_SEARCH, SEQ_PHASE_LOCK, SEQ_TRAIN,
                                   SEQ_MLSE_ENABLE};

  always_ff @(posedge clk) begin
    acquire_last <= acquire;
  end

  always_comb begin
    if (!transient || state_last == SEQ_WAIT_SIGNAL || cfg != cfg_last) begin
      acquire = '0;
    end else if (acquire_last == '1) begin
      acquire = acquire_last;
    end else begin
      acquire = acquire_last + 1'b1;
    end
  end

  assign acquire_bound = rank_bound + search_bound + one_if_zero(
      cfg.phase_timeout
  ) * window + one_if_zero(
      cfg.train
  ) * window + STAY_W'(SEQ_MLSE_FILL) + one_if_zero(
      cfg.mlse_windows
  ) * window + gear_length + window;

  a_acquire_bound :
  assert property (transient |-> acquire < acquire_bound);

  // Cover points
  // ---------------------------------------------------------------------------

  c_seq_disabled :
  cover property (state == SEQ_DISABLED);

  c_seq_wait_signal :
  cover property (state == SEQ_WAIT_SIGNAL);

  c_seq_freq_search :
  cover property (state == SEQ_FREQ_SEARCH);

  c_seq_phase_lock :
  cover property (state == SEQ_PHASE_LOCK);

  c_seq_train :
  cover property (state == SEQ_TRAIN);

  c_seq_mlse_enable :
  cover property (state == SEQ_MLSE_ENABLE);

  c_seq_locked :
  cover property (state == SEQ_LOCKED);

  c_seq_rank :
  cover property (state == SEQ_RANK);

  c_seq_rank_left :
  cover property (rank_left);

  c_seq_next_preset :
  cover property (freq_preset && bin == '0 && position != '0);

  c_seq_early_fail :
  cover property (early);

  c_seq_locked_preset0 :
  cover property (state == SEQ_LOCKED && preset == PRESET_INDEX_W'(0));

  c_seq_locked_preset1 :
  cover property (state == SEQ_LOCKED && preset == PRESET_INDEX_W'(1));

  c_seq_locked_preset2 :
  cover property (state == SEQ_LOCKED && preset == PRESET_INDEX_W'(2));

  c_seq_locked_preset3 :
  cover property (state == SEQ_LOCKED && preset == PRESET_INDEX_W'(3));

  c_seq_relock_los :
  cover property (relock && cause == CAUSE_LOS);

  c_seq_relock_search :
  cover property (relock && cause == CAUSE_SEARCH);

  c_seq_relock_timeout :
  cover property (relock && cause == CAUSE_TIMEOUT);

  c_seq_relock_lol :
  cover property (relock && cause == CAUSE_LOL);

  c_seq_relock_host :
  cover property (relock && cause == CAUSE_HOST);

endmodule
