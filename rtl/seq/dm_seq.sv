// =============================================================================
// dm_seq.sv : link sequencer for acquisition, training and lock
// =============================================================================

module dm_seq
  import dm_pkg::*;
#(
    parameter int LANES  = LANE_WIDTH_DEFAULT,
    parameter int STATES = MLSE_STATES
) (
    input logic                clk,
    input logic                rst_n,
          dm_decision_if.snk   early_tap,
          dm_decision_if.snk   late_tap,
          dm_csr_if.seq        csr,
          dm_loop_csr_if.seq   loop_csr,
          dm_target_if.unit    target,
          dm_coef_if.seq       coef,
          dm_level_host_if.seq level,
          dm_phase_if.seq      phase,
          dm_seq_if.seq        seq
);

  localparam int WINDOWS_MAX = (1 << SEQ_WINDOWS_W) - 1;
  localparam logic [SEQ_TIMER_W-1:0] FILL_LAST = SEQ_TIMER_W'(SEQ_MLSE_FILL - 1);
  localparam int PRESET_W = FREQ_W + SEQ_BINS_W;
  localparam int UNRELIABLE_W = $clog2(SEQ_LOCK_POSITIONS + 1);
  localparam int FREQ_MAX = (1 << (FREQ_W - 1)) - 1;

  seq_cfg_t cfg;
  assign cfg = loop_csr.seq_cfg;

  // Inputs the sequencer does not use
  logic unused_adapt_cfg;
  assign unused_adapt_cfg = ^{
      csr.slicer_cfg.derived,
      csr.slicer_cfg.thr_lo,
      csr.slicer_cfg.thr_mid,
      csr.slicer_cfg.thr_hi,
      csr.slicer_cfg.margin,
      loop_csr.adapt_cfg.freeze,
      loop_csr.adapt_cfg.alpha_en,
      loop_csr.adapt_cfg.mu,
      loop_csr.adapt_cfg.mu_target,
      loop_csr.adapt_cfg.commit_log2,
      coef.commit_done,
      coef.commit_src,
      cfg.rank_step
  };

  // ---------------------------------------------------------------------------
  // Effective settings
  // ---------------------------------------------------------------------------
  function automatic logic [SEQ_WINDOWS_W-1:0] at_least_one(input logic [SEQ_WINDOWS_W-1:0] count);
    return (count == '0) ? SEQ_WINDOWS_W'(1) : count;
  endfunction

  logic [  SEQ_WIN_W-1:0] win_log2;
  logic [SEQ_TIMER_W-1:0] win_mask;
  logic [ SEQ_BINS_W-1:0] bin_total;

  assign win_log2 = (cfg.win_log2 < SEQ_WIN_W'(SEQ_WIN_MIN)) ? SEQ_WIN_W'(SEQ_WIN_MIN) : cfg.win_log2;
  assign win_mask = ~({SEQ_TIMER_W{1'b1}} << win_log2);
  assign bin_total = (cfg.bin_count == '0) ? SEQ_BINS_W'(1) : cfg.bin_count;

  // ---------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------
  seq_state_e                         state_q;
  seq_state_e                         state_d;
  relock_cause_e                      cause_q;
  logic          [   SEQ_TIMER_W-1:0] timer_q;
  logic                               restart_q;
  logic                               moved_q;
  logic                               moved_d;
  logic                               mlse_route_q;
  logic                               mlse_route_d;
  logic                               tap_late_q;
  logic          [    SEQ_BINS_W-1:0] bin_q;
  logic          [PRESET_INDEX_W-1:0] position_q;
  logic          [ SEQ_WINDOWS_W-1:0] windows_q;
  logic          [ SEQ_WINDOWS_W-1:0] run_q;
  logic          [       COUNT_W-1:0] relocks_q;
  logic          [       COUNT_W-1:0] relocks_up_q;
  logic          [       COUNT_W-1:0] acquire_cycles_q;
  logic          [       COUNT_W-1:0] lock_time_q;
  logic                               relock_q;
  logic                               hold_q;
  logic                               rank_q;

  // ---------------------------------------------------------------------------
  // Lock test
  // ---------------------------------------------------------------------------
  logic                               tap_late;
  logic                               restart;
  logic                               window_end;
  logic                               window_good;
  logic          [  UNRELIABLE_W-1:0] unreliable;
  logic          [    SEQ_THRESH_W:0] running;
  logic          [       SCALE_W-1:0] lock_scale;
  logic          [       ALPHA_W-1:0] lock_alpha;
  logic signed   [        BETA_W-1:0] lock_beta;

  assign window_end = (timer_q & win_mask) == win_mask;

  // The slicer's decisions are judged against its own scale and the MLSE's
  // against the target, because under host ownership L may be set for the
  // shadow bank and differ from the preset's levels. With FOLLOW set the
  // slicer's scale is L as well.
  assign lock_scale = (tap_late || csr.slicer_cfg.follow) ? target.scale : csr.slicer_cfg.scale;
  assign lock_alpha = tap_late ? target.alpha : '0;
  assign lock_beta  = tap_late ? target.beta : '0;

  dm_seq_lock #(
      .LANES (LANES),
      .STATES(STATES)
  ) u_lock (
      .clk       (clk),
      .rst_n     (rst_n),
      .early_tap (early_tap),
      .late_tap  (late_tap),
      .tap_late  (tap_late),
      .clear     (restart),
      .window_end(window_end),
      .thresh    (cfg.thresh),
      .prop_valid(phase.prop_valid),
      .prop      (phase.prop),
      .drift     (cfg.drift),
      .scale     (lock_scale),
      .alpha     (lock_alpha),
      .beta      (lock_beta),
      .count     (unreliable),
      .running   (running),
      .good      (window_good)
  );

  // ---------------------------------------------------------------------------
  // Window tallies
  // ---------------------------------------------------------------------------
  logic                   window_bad;
  logic                   run_hit;
  logic [SEQ_WINDOWS_W:0] windows_next;
  logic [SEQ_WINDOWS_W:0] run_next;

  // In locked a window also fails while the PRBS checker is unlocked, when
  // the host asks for it
  assign window_bad   = !window_good || (state_q == SEQ_LOCKED && cfg.prbs_lol && !csr.prbs_locked);
  assign run_hit      = (state_q == SEQ_LOCKED) ? window_bad : !window_bad;
  assign windows_next = (SEQ_WINDOWS_W + 1)'(windows_q) + 1'b1;
  assign run_next     = (SEQ_WINDOWS_W + 1)'(run_q) + 1'b1;

  // Counts end a state at or above their setting, so a smaller value written
  // in the middle of a state still ends it at the next window.
  logic dwell_done;
  logic lock_good_done;
  logic phase_timeout_done;
  logic train_done;
  logic mlse_done;
  logic lol_done;
  logic last_bin;

  assign dwell_done = windows_next >= (SEQ_WINDOWS_W + 1)'(at_least_one(cfg.dwell));
  assign lock_good_done = run_next >= (SEQ_WINDOWS_W + 1)'(at_least_one(cfg.lock_good));
  assign phase_timeout_done = windows_next >= (SEQ_WINDOWS_W + 1)'(at_least_one(cfg.phase_timeout));
  assign train_done = windows_next >= (SEQ_WINDOWS_W + 1)'(at_least_one(cfg.train));
  assign mlse_done = windows_next >= (SEQ_WINDOWS_W + 1)'(at_least_one(cfg.mlse_windows));
  assign lol_done = run_next >= (SEQ_WINDOWS_W + 1)'(at_least_one(cfg.lol_count));
  assign last_bin = (SEQ_BINS_W + 1)'(bin_q) + 1'b1 >= (SEQ_BINS_W + 1)'(bin_total);

  // Preset ranking
  logic [SEQ_RANK_COUNT_W-1:0]                     rank_count;
  logic                                            ranking;
  logic                                            ranking_used;
  logic                                            rank_done;
  logic                                            rank_entry;
  logic                                            rank_skip;
  logic                                            rank_exit;
  logic                                            rank_load;
  logic [  PRESET_INDEX_W-1:0]                     rank_index;
  logic [         PRESETS-1:0][PRESET_INDEX_W-1:0] order;
  logic [         PRESETS-1:0][   SEQ_SCORE_W-1:0] score;

  assign ranking      = state_q == SEQ_RANK;
  assign ranking_used = rank_count >= SEQ_RANK_COUNT_W'(2);

  // Search positions in the order
  logic last_preset;

  assign last_preset = (SEQ_RANK_COUNT_W'(position_q) + 1'b1) >= rank_count;

  // Early fail
  logic early_armed;
  logic early;

  assign early_armed = state_q == SEQ_FREQ_SEARCH && cfg.early_thresh != '0 &&
                       windows_q >= cfg.early_start;
  assign early = early_armed && running > (SEQ_THRESH_W + 1)'(cfg.early_thresh);

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  typedef struct packed {
    seq_state_e    state;
    logic          relock;
    relock_cause_e cause;
    logic          next_bin;
    logic          next_preset;
    logic          move;
    logic          restart;
  } outcome_t;

  logic          run;
  logic          relock;
  relock_cause_e relock_cause;
  logic          next_bin;
  logic          next_preset;
  logic          move;
  outcome_t      on_good;
  outcome_t      on_bad;
  outcome_t      on_early;
  outcome_t      taken;

  assign run = rst_n && cfg.auto_en && csr.lane_en;

  // A relock re-enters wait for signal and restarts the timer even from
  // wait for signal itself
  function automatic outcome_t outcome(input logic bad, input logic fail);
    outcome_t next;
    next.state       = state_q;
    next.relock      = 1'b0;
    next.cause       = CAUSE_NONE;
    next.next_bin    = 1'b0;
    next.next_preset = 1'b0;
    next.move        = 1'b0;

    if (!run) begin
      next.state = SEQ_DISABLED;
    end else if (state_q == SEQ_DISABLED) begin
      next.state = SEQ_WAIT_SIGNAL;
    end else if (csr.los && state_q != SEQ_WAIT_SIGNAL) begin
      next.relock = 1'b1;
      next.cause  = CAUSE_LOS;
    end else if (loop_csr.relock_cmd) begin
      next.relock = 1'b1;
      next.cause  = CAUSE_HOST;
    end else begin
      case (state_q)
        SEQ_WAIT_SIGNAL: begin
          if (!csr.los) begin
            next.state = ranking_used ? SEQ_RANK : SEQ_FREQ_SEARCH;
          end
        end

        SEQ_RANK: begin
          if (rank_done) begin
            next.state = SEQ_FREQ_SEARCH;
          end
        end

        // An early fail ends the bin as a bad last window would
        SEQ_FREQ_SEARCH: begin
          if (fail || (window_end && dwell_done)) begin
            if (!bad && !fail) begin
              next.state = SEQ_PHASE_LOCK;
            end else if (!last_bin) begin
              next.next_bin = 1'b1;
            end else if (!last_preset) begin
              next.next_preset = 1'b1;
            end else begin
              next.relock = 1'b1;
              next.cause  = CAUSE_SEARCH;
            end
          end
        end

        SEQ_PHASE_LOCK: begin
          if (window_end) begin
            if (!bad && lock_good_done) begin
              next.state = SEQ_TRAIN;
            end else if (phase_timeout_done) begin
              next.relock = 1'b1;
              next.cause  = CAUSE_TIMEOUT;
            end
          end
        end

        SEQ_TRAIN: begin
          if (window_end && train_done) begin
            if (bad) begin
              next.relock = 1'b1;
              next.cause  = CAUSE_TIMEOUT;
            end else if (cfg.mlse) begin
              next.state = SEQ_MLSE_ENABLE;
            end else begin
              next.state = SEQ_LOCKED;
            end
          end
        end

        SEQ_MLSE_ENABLE: begin
          if (!moved_q) begin
            next.move = timer_q == FILL_LAST;
          end else if (window_end && mlse_done && !target.acquire) begin
            if (bad) begin
              next.relock = 1'b1;
              next.cause  = CAUSE_TIMEOUT;
            end else begin
              next.state = SEQ_LOCKED;
            end
          end
        end

        SEQ_LOCKED: begin
          if (window_end && bad && lol_done) begin
            next.relock = 1'b1;
            next.cause  = CAUSE_LOL;
          end
        end

        default: begin
          next.state = SEQ_DISABLED;
        end
      endcase
    end


    if (next.relock) begin
      next.state = SEQ_WAIT_SIGNAL;
    end
    next.restart = next.relock || (next.state != state_q) || next.next_bin ||
                   next.next_preset || next.move;
    return next;
  endfunction

  // The window result comes late from the drift compare, and the early fail
  // from the running count, so every outcome is formed first and the results
  // only select one of them
  always_comb begin
    on_good  = outcome(1'b0, 1'b0);
    on_bad   = outcome(1'b1, 1'b0);
    on_early = outcome(1'b1, 1'b1);
    taken    = early ? on_early : window_bad ? on_bad : on_good;
  end

  assign state_d      = taken.state;
  assign relock       = taken.relock;
  assign relock_cause = taken.cause;
  assign next_bin     = taken.next_bin;
  assign next_preset  = taken.next_preset;
  assign move         = taken.move;
  assign restart      = taken.restart;

  // ---------------------------------------------------------------------------
  // State, timer and tallies
  // ---------------------------------------------------------------------------
  always_comb begin
    moved_d = moved_q;
    if (move) begin
      moved_d = 1'b1;
    end else if (state_d != state_q || relock) begin
      moved_d = 1'b0;
    end
  end

  always_comb begin
    mlse_route_d = mlse_route_q;
    if (state_d == SEQ_LOCKED && state_q != SEQ_LOCKED) begin
      mlse_route_d = state_q == SEQ_MLSE_ENABLE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q      <= SEQ_DISABLED;
      timer_q      <= '0;
      restart_q    <= 1'b0;
      moved_q      <= 1'b0;
      mlse_route_q <= 1'b0;
      tap_late_q   <= 1'b0;
      bin_q        <= '0;
      position_q   <= '0;
      windows_q    <= '0;
      run_q        <= '0;
      hold_q       <= 1'b0;
      rank_q       <= 1'b0;
    end else begin
      state_q   <= state_d;
      restart_q <= restart;

      // The timer wraps in locked, which keeps its window ends periodic
      if (restart) begin
        timer_q   <= '0;
        windows_q <= '0;
        run_q     <= '0;
      end else begin
        timer_q <= timer_q + 1'b1;
        if (window_end) begin
          if (windows_q != SEQ_WINDOWS_W'(WINDOWS_MAX)) begin
            windows_q <= windows_q + 1'b1;
          end
          if (!run_hit) begin
            run_q <= '0;
          end else if (run_q != SEQ_WINDOWS_W'(WINDOWS_MAX)) begin
            run_q <= run_q + 1'b1;
          end
        end
      end

      moved_q <= moved_d;
      mlse_route_q <= mlse_route_d;
      tap_late_q   <= (state_d == SEQ_MLSE_ENABLE && moved_d) ||
                      (state_d == SEQ_LOCKED && mlse_route_d);

      rank_q <= state_d == SEQ_RANK;
      hold_q <= state_d inside {SEQ_WAIT_SIGNAL, SEQ_RANK, SEQ_FREQ_SEARCH, SEQ_PHASE_LOCK,
                                SEQ_TRAIN};

      if (state_d == SEQ_FREQ_SEARCH && state_q != SEQ_FREQ_SEARCH) begin
        bin_q      <= '0;
        position_q <= '0;
      end else if (next_preset) begin
        bin_q      <= '0;
        position_q <= position_q + 1'b1;
      end else if (next_bin) begin
        bin_q <= bin_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Relock and acquisition counters
  // ---------------------------------------------------------------------------
  // The acquisition count is 1 in the first cycle of wait for signal, so at
  // the edge into locked it equals the cycles since the acquisition start.
  // The relock event is the first cycle of wait for signal, where the state,
  // cause and count already show it, so the interrupt is set with LOCK_CHANGE.
  logic               acquire;
  logic               lock_entry;
  logic [COUNT_W-1:0] relocks_up;

  assign acquire    = restart && state_d == SEQ_WAIT_SIGNAL;
  assign lock_entry = state_d == SEQ_LOCKED && state_q != SEQ_LOCKED;

  // The relock count plus one is kept in a register of its own and advanced
  // one cycle after each relock, so the late relock decision only selects a
  // load. Synthesis folds an enable on relocks_q + 1 into the carry chain.
  assign relocks_up = relock_q ? relocks_up_q + 1'b1 : relocks_up_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cause_q          <= CAUSE_NONE;
      relock_q         <= 1'b0;
      relocks_q        <= '0;
      relocks_up_q     <= COUNT_W'(1'b1);
      acquire_cycles_q <= '0;
      lock_time_q      <= '0;
    end else begin
      relock_q <= relock;

      relocks_up_q <= relocks_up;
      if (relock) begin
        cause_q <= relock_cause;
        if (relocks_q != '1) begin
          relocks_q <= relocks_up;
        end
      end

      if (acquire) begin
        acquire_cycles_q <= COUNT_W'(1'b1);
      end else if (acquire_cycles_q != '1) begin
        acquire_cycles_q <= acquire_cycles_q + 1'b1;
      end

      if (lock_entry) begin
        lock_time_q <= acquire_cycles_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frequency search preset
  // ---------------------------------------------------------------------------
  // Bin k presets ceil(k/2) STEP, positive for odd k. The product is
  // saturated to the signed range of F for large steps.
  logic [SEQ_BINS_W-1:0] bin_multiple;
  logic [  PRESET_W-1:0] preset_magnitude;
  logic [    FREQ_W-1:0] preset;

  assign bin_multiple     = SEQ_BINS_W'(((SEQ_BINS_W + 1)'(bin_q) + 1'b1) >> 1);
  assign preset_magnitude = PRESET_W'(bin_multiple) * PRESET_W'(cfg.freq_step);

  always_comb begin
    if (bin_q[0]) begin
      preset = (preset_magnitude > PRESET_W'(FREQ_MAX)) ? FREQ_W'(FREQ_MAX) :
                                                          preset_magnitude[FREQ_W-1:0];
    end else begin
      preset = (preset_magnitude > PRESET_W'(FREQ_MAX + 1)) ? FREQ_W'(FREQ_MAX + 1) :
                                                              FREQ_W'(-preset_magnitude);
    end
  end

  // ---------------------------------------------------------------------------
  // Scale tracker
  // ---------------------------------------------------------------------------
  // TA follows half the mean |y| of positions 0 to 31 of the early tap, which
  // is L for equally likely PAM4 symbols whatever the preset's gain. The sum
  // of a vector is registered and taken at the next edge.
  localparam int TRACK_SUM_W = Y_W + $clog2(SEQ_LOCK_POSITIONS);
  localparam int TRACK_ERR_W = TRACK_SUM_W + 2;
  localparam int TRACK_NEXT_W = TARGET_SCALE_W + 2;
  localparam logic [TARGET_SCALE_W-1:0] TRACK_MAX = '1;

  logic [           Y_W-1:0] magnitude     [SEQ_LOCK_POSITIONS];
  logic [   TRACK_SUM_W-1:0] track_sum;
  logic [   TRACK_SUM_W-1:0] track_sum_q;
  logic                      track_valid_q;
  logic [TARGET_SCALE_W-1:0] track_acc_q;
  logic                      tracking;

  always_comb begin
    track_sum = '0;
    for (int p = 0; p < SEQ_LOCK_POSITIONS; p++) begin
      magnitude[p] = early_tap.y[p][Y_W-1] ? -early_tap.y[p] : early_tap.y[p];
      track_sum    = track_sum + TRACK_SUM_W'(magnitude[p]);
    end
  end

  logic signed [ TRACK_ERR_W-1:0] track_error;
  logic signed [ TRACK_ERR_W-1:0] track_step;
  logic signed [TRACK_NEXT_W-1:0] track_next;

  // 64 L is the sum of 2L over the 32 positions
  assign track_error = TRACK_ERR_W'(track_sum_q) -
                       TRACK_ERR_W'({track_acc_q[TARGET_SCALE_W-1-:SCALE_W], 6'b0});
  assign track_step = (track_error + TRACK_ERR_W'(1 << (SEQ_TRACK_SHIFT - 1))) >>> SEQ_TRACK_SHIFT;
  assign track_next = TRACK_NEXT_W'(track_acc_q) + TRACK_NEXT_W'(track_step);

  assign tracking = rst_n && cfg.track && state_q inside {SEQ_RANK, SEQ_FREQ_SEARCH, SEQ_PHASE_LOCK};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_sum_q   <= '0;
      track_valid_q <= 1'b0;
    end else begin
      track_sum_q   <= track_sum;
      track_valid_q <= early_tap.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || seq.acq_start) begin
      track_acc_q <= {loop_csr.adapt_cfg.init_scale, {TARGET_FRAC{1'b0}}};
    end else if (tracking && track_valid_q) begin
      if (track_next < 0) begin
        track_acc_q <= '0;
      end else if (track_next > TRACK_NEXT_W'(TRACK_MAX)) begin
        track_acc_q <= TRACK_MAX;
      end else begin
        track_acc_q <= track_next[TARGET_SCALE_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Preset list
  // ---------------------------------------------------------------------------
  logic                      wait_load;
  logic                      search_load;
  logic                      preset_load;
  logic [PRESET_INDEX_W-1:0] preset_index;
  logic [PRESET_INDEX_W-1:0] preset_q;
  logic [PRESET_INDEX_W-1:0] last_q;
  logic                      last_valid_q;

  // Ranking entry and exit do not depend on the window result, so they are
  // taken from the good outcome, which is off the late path
  assign rank_entry = state_q == SEQ_WAIT_SIGNAL && on_good.state == SEQ_RANK;
  assign rank_skip  = state_q == SEQ_WAIT_SIGNAL && on_good.state == SEQ_FREQ_SEARCH;
  assign rank_exit  = state_q == SEQ_RANK && on_good.state == SEQ_FREQ_SEARCH;

  dm_seq_rank u_rank (
      .clk          (clk),
      .rst_n        (rst_n),
      .ranking      (ranking),
      .clear_scores (rank_entry),
      .clear_order  (rank_skip),
      .form         (rank_exit),
      .timer        (timer_q),
      .count_setting(cfg.rank_count),
      .log2_setting (cfg.rank_log2),
      .count        (unreliable),
      .last_valid   (last_valid_q),
      .last         (last_q),
      .used         (rank_count),
      .done         (rank_done),
      .load         (rank_load),
      .load_index   (rank_index),
      .score        (score),
      .order        (order)
  );

  // Loads
  assign wait_load   = seq.acq_start;
  assign search_load = restart_q && state_q == SEQ_FREQ_SEARCH && bin_q == '0;
  assign preset_load = wait_load || rank_load || search_load;

  always_comb begin
    if (rank_load) begin
      preset_index = rank_index;
    end else if (search_load) begin
      preset_index = order[position_q];
    end else if (last_valid_q) begin
      preset_index = last_q;
    end else begin
      preset_index = '0;
    end
  end

  // Preset in use and last locked
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preset_q     <= '0;
      last_q       <= '0;
      last_valid_q <= 1'b0;
    end else begin
      if (preset_load) begin
        preset_q <= preset_index;
      end
      if (lock_entry) begin
        last_q       <= preset_q;
        last_valid_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Controls
  // ---------------------------------------------------------------------------
  logic mlse_on;
  logic mlse_start;
  logic adapt_allow;

  assign mlse_on = state_q == SEQ_MLSE_ENABLE || (state_q == SEQ_LOCKED && mlse_route_q);
  // The late-tap select fans out to every position of the clock recovery tap
  // mux, so it leaves a flop loaded from the next state rather than a decode.
  assign tap_late = tap_late_q;
  assign mlse_start = restart_q && state_q == SEQ_MLSE_ENABLE && !moved_q;
  assign adapt_allow = state_q inside {SEQ_DISABLED, SEQ_TRAIN, SEQ_MLSE_ENABLE, SEQ_LOCKED};

  assign seq.active = state_q != SEQ_DISABLED;
  assign seq.state = state_q;
  assign seq.locked = state_q == SEQ_LOCKED;
  assign seq.acq_start = restart_q && state_q == SEQ_WAIT_SIGNAL;
  assign seq.cdr_run      = state_q inside {SEQ_FREQ_SEARCH, SEQ_PHASE_LOCK, SEQ_TRAIN,
                                            SEQ_MLSE_ENABLE, SEQ_LOCKED};
  assign seq.cdr_late = tap_late;

  // The FFE output changes target at MLSE enable, and the late tap carries
  // MLSE decisions only 61 cycles after the move, so the detector rests until
  // then and the loop follows its frequency integrator.
  assign seq.cdr_hold = state_q == SEQ_MLSE_ENABLE &&
                        (!moved_q || timer_q < SEQ_TIMER_W'(SEQ_CDR_HOLD));
  assign seq.track_gains = state_q inside {SEQ_TRAIN, SEQ_MLSE_ENABLE, SEQ_LOCKED};
  assign seq.adapt_allow = adapt_allow;
  // With the sequencer disabled, MLSE mode follows MLSE_CTRL.ENABLE
  assign seq.mlse_mode = (state_q == SEQ_DISABLED) ? csr.mlse_en : mlse_on;
  assign seq.mlse_en = mlse_on;
  assign seq.path_mlse = tap_late;
  assign seq.freq_preset = restart_q && state_q == SEQ_FREQ_SEARCH;
  assign seq.freq_bin = preset;

  // L is loaded at the acquisition start and with the host's shadow commit,
  // and follows the tracker while it runs
  assign seq.scale_load = seq.acq_start || tracking || coef.seq_shadow;
  assign seq.scale_init = tracking ? track_acc_q[TARGET_SCALE_W-1-:SCALE_W] :
                                     loop_csr.adapt_cfg.init_scale;

  assign seq.rank = rank_q;

  assign coef.adapt_enable = adapt_allow;
  assign coef.seq_preset = preset_load;
  assign coef.seq_index = preset_index;
  assign coef.seq_shadow = mlse_start && coef.owner == OWNER_HOST;
  assign coef.seq_hold = hold_q;

  // Under host ownership the table waits until the committed shadow set
  // reaches the FFE output, and is built from the host's scale and alpha
  // that L and alpha take with the commit.
  localparam logic [SEQ_TIMER_W-1:0] SET_AT_FFE = SEQ_TIMER_W'(APPLY_DELAY + INGRESS_LATENCY +
                                                               FFE_LATENCY);

  logic host_set_q;
  logic host_init;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_set_q <= 1'b0;
    end else if (mlse_start) begin
      host_set_q <= coef.owner == OWNER_HOST;
    end
  end

  assign host_init = state_q == SEQ_MLSE_ENABLE && !moved_q && timer_q == SET_AT_FFE && host_set_q;

  assign level.seq_init = (mlse_start && coef.owner != OWNER_HOST) || host_init;
  assign level.seq_scale = target.scale;
  assign level.seq_alpha = loop_csr.adapt_cfg.init_alpha;
  assign level.seq_beta  = loop_csr.adapt_cfg.init_beta;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign loop_csr.seq_cause = cause_q;
  assign loop_csr.seq_bin = bin_q;
  assign loop_csr.seq_relocks = relocks_q;
  assign loop_csr.seq_lock_time = lock_time_q;
  assign loop_csr.seq_relock = relock_q;
  assign loop_csr.seq_hold = hold_q;
  assign loop_csr.seq_preset = preset_q;
  assign loop_csr.seq_last = last_q;
  assign loop_csr.seq_last_valid = last_valid_q;
  assign loop_csr.seq_order = order;
  assign loop_csr.seq_score = score;

endmodule
