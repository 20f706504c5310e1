// =============================================================================
// tb_presets_pkg.sv : preset list, bank hold and ranking lane tests
// =============================================================================

`timescale 1ns / 10ps

package tb_presets_pkg;

  import dm_pkg::*;
  import tb_lane_pkg::*;
  import tb_loops_pkg::*;
  import tb_slip_pkg::*;

  // Ranking slots of 2 * 2**RANK_LOG2 cycles on the ideal channel
  localparam int RANK_LOG2    = 5;
  localparam int RANK_SLOT    = 2 << RANK_LOG2;

  // Search of one preset on the ideal channel: BINS * DWELL * W cycles
  localparam int BANK_BINS    = 2;
  localparam int BANK_DWELL   = 2;
  localparam int BANK_SEARCH  = BANK_BINS * BANK_DWELL * (1 << tb_loops::FAST_WIN);

  // Marker values of tap MARK_TAP, so one read names the set in a bank
  localparam int SHADOW_MARK  = 8;
  localparam int STAGING_MARK = 30;

  localparam int unsigned IRQ_REFUSE_MASK = 32'h0000_0008;

  class tb_presets extends tb_slip;

    int unsigned ADAPT_FREEZE;
    int unsigned GEAR_TIME_MASK;

    // Sets published to the preset list, by index
    int          sets[PRESETS][TAPS];
    int          set_cursor[PRESETS];

    function new(tb_env env);
      super.new(env);
      ADAPT_FREEZE   = tb_field_mask("ADAPT_CTRL.FREEZE");
      GEAR_TIME_MASK = tb_field_mask("ADAPT_CTRL.GEAR_TIME");
    endfunction

    // -------------------------------------------------------------------------
    // Entry
    // -------------------------------------------------------------------------
    task run_presets(string test);
      int  p = 0;
      real offset = 0.0;
      real phase = -1.0;
      this.test = test;
      check_header();
      void'($value$plusargs("PROFILE=%d", p));
      void'($value$plusargs("PPM=%f", offset));
      void'($value$plusargs("PHASE=%f", phase));
      if (tb_field_mask("STATUS.SEQ_BANK") != 0 && tb_field_mask("STATUS.SEQ_BANK") != ST_SEQ_BANK)
        tb_log::error("STATUS.SEQ_BANK of the header is not bit 8");
      if (tb_preset_count() != PRESETS)
        tb_log::error($sformatf("model header has %0d presets, the package %0d", tb_preset_count(),
                                PRESETS));
      case (test)
        "bank_hold":        t_bank_hold();
        "preset_list":      t_preset_list();
        "adapt_mu_write":   t_adapt_mu_write();
        "acq_rank_fail":    t_acq_rank_fail(p, offset, phase);
        "rank_order_short": t_rank_order_short();
        "gear_time_write":  t_gear_time_write();
        default:            tb_log::error($sformatf("unknown preset test '%s'", test));
      endcase
      env.watch_pi = 0;
    endtask

    // -------------------------------------------------------------------------
    // Register helpers
    // -------------------------------------------------------------------------
    task read_seq(output int state, output int in_use, output int last, output bit last_valid,
                  output int order[PRESETS]);
      int unsigned word;
      env.read(ADDR_SEQ_STATUS, word);
      state      = take(word, 0, 3);
      in_use     = take(word, 12, 2);
      last       = take(word, 16, 2);
      last_valid = take(word, 18, 1);
      for (int i = 0; i < PRESETS; i++) order[i] = take(word, 24 + 2 * i, 2);
    endtask

    task read_scores(output int score[PRESETS]);
      int unsigned word;
      env.read(ADDR_SEQ_SCORE01, word);
      score[0] = take(word, 0, 16);
      score[1] = take(word, 16, 16);
      env.read(ADDR_SEQ_SCORE23, word);
      score[2] = take(word, 0, 16);
      score[3] = take(word, 16, 16);
    endtask

    // Ascending score, ties to the lower index, and a preset that locked
    // since rst_n in front
    function void rank_order(int score[PRESETS], bit last_valid, int last,
                             output int order[PRESETS]);
      bit used[PRESETS];
      int n = 0;
      foreach (used[i]) used[i] = 0;
      if (last_valid) begin
        order[n++] = last;
        used[last] = 1;
      end
      while (n < PRESETS) begin
        int best = -1;
        for (int i = 0; i < PRESETS; i++)
          if (!used[i] && (best < 0 || score[i] < score[best])) best = i;
        order[n++] = best;
        used[best] = 1;
      end
    endfunction

    function string order_text(int order[PRESETS]);
      return $sformatf("%0d %0d %0d %0d", order[0], order[1], order[2], order[3]);
    endfunction

    task check_order(int score[PRESETS], bit last_valid, int last, int seen[PRESETS],
                     string what);
      int expected[PRESETS];
      rank_order(score, last_valid, last, expected);
      tb_log::info($sformatf("%s: scores %0d %0d %0d %0d, order %s", what, score[0], score[1],
                             score[2], score[3], order_text(seen)));
      if (seen != expected)
        tb_log::error($sformatf("%s: SEQ_STATUS.ORDER %s, expected %s", what, order_text(seen),
                                order_text(expected)));
    endtask

    function void marker_set(int marker, output int coef[TAPS]);
      foreach (coef[k]) coef[k] = 0;
      coef[0]        = 256;
      coef[MARK_TAP] = marker;
    endfunction

    task read_marker(int base, output int marker);
      int unsigned word;
      env.read(base + 4 * MARK_TAP, word);
      marker = $signed(word);
    endtask

    task expect_active(int marker, string what);
      int seen;
      read_marker(tb_regs::ACTIVE_COEF, seen);
      if (seen != marker)
        tb_log::error($sformatf("%s: active marker tap %0d, expected %0d", what, seen, marker));
    endtask

    task expect_preset(int index, int marker, string what);
      int seen;
      env.write(ADDR_PRESET_SEL, index);
      read_marker(tb_regs::PRESET_COEF, seen);
      if (seen != marker)
        tb_log::error($sformatf("%s: preset %0d marker tap %0d, expected %0d", what, index, seen,
                                marker));
    endtask

    // Every tap and the cursor of one preset, through PRESET_SEL
    task check_preset(int index, int coef[TAPS], int cursor, string what);
      int unsigned word;
      int          wrong = 0;
      env.write(ADDR_PRESET_SEL, index);
      for (int k = 0; k < TAPS; k++) begin
        env.read(tb_regs::PRESET_COEF + 4 * k, word);
        if ($signed(word) != coef[k]) begin
          if (wrong == 0)
            tb_log::error($sformatf("%s: preset %0d tap %0d reads %0d, expected %0d", what, index,
                                    k, $signed(word), coef[k]));
          wrong++;
        end
      end
      env.read(tb_regs::PRESET_CURSOR, word);
      if (word != cursor) begin
        tb_log::error($sformatf("%s: preset %0d cursor %0d, expected %0d", what, index, word,
                                cursor));
        wrong++;
      end
      if (wrong > 1) tb_log::error($sformatf("%s: preset %0d, %0d entries wrong", what, index, wrong));
    endtask

    task check_reset_presets(string what);
      int coef[TAPS];
      int cursor;
      for (int i = 0; i < PRESETS; i++) begin
        reset_preset(i, coef, cursor);
        check_preset(i, coef, cursor, what);
      end
    endtask

    task read_state(output int state);
      int cause;
      int bin_index;
      read_status(state, cause, bin_index);
    endtask

    // Lane relock by command in a planned cycle
    task relock_at(longint access);
      bit err;
      write_at(access, ADDR_SEQ_CMD, 1, err);
      if (err) tb_log::error("SEQ_CMD.RELOCK refused");
    endtask

    // -------------------------------------------------------------------------
    // Ideal channel with four marked presets
    // -------------------------------------------------------------------------
    // Preset i is the unit main tap at cursor 0 with i + 1 in the marked tap,
    // and the shadow carries SHADOW_MARK there. Every flag is unreliable, so
    // each ranking slot scores the same and the windows are good exactly when
    // THRESH is large. The adaptation engine is frozen and its gear is off,
    // so only the sequencer and the host change the active bank.
    task bring_up_bank(bit adapt);
      int unsigned word;
      string       owner;
      adapt_owner = adapt;
      mlse        = 1;
      open(3, -1.0, 0.0);
      tb_loops_set_phase(0.0);
      reset_lane(1);
      env.read(ADDR_ADAPT_CTRL, word);
      env.write(ADDR_ADAPT_CTRL, (word | ADAPT_FREEZE) & ~GEAR_TIME_MASK);

      for (int i = 0; i < PRESETS; i++) begin
        marker_set(i + 1, sets[i]);
        set_cursor[i] = 0;
      end
      marker_set(SHADOW_MARK, shadow);
      preset        = sets[0];
      preset_cursor = 0;
      shadow_cursor = 0;
      own_preset    = 0;
      scale         = 128;
      alpha         = 0;
      program_host();
      for (int i = 0; i < PRESETS; i++) publish_preset(sets[i], set_cursor[i], i);

      env.write(tb_regs::SLICER_CFG, tb_regs::field("SLICER_CFG.SCALE", scale) |
                tb_regs::field("SLICER_CFG.MARGIN", 511));
      env.write(tb_regs::MLSE_CFG, tb_regs::field("MLSE_CFG.MARGIN", 2047) |
                tb_regs::field("MLSE_CFG.SHIFT", 3));
      env.write(tb_regs::UPDATE, APPLY);
      env.write(tb_regs::LOS_TIME, tb_regs::field("LOS_TIME.WIN_LOG2", 4) |
                tb_regs::field("LOS_TIME.ASSERT_COUNT", 1) |
                tb_regs::field("LOS_TIME.RELEASE_COUNT", 1));
      fast_config(BANK_DWELL, 8, 8, 2, 'hffff, BANK_BINS);
      env.read(ADDR_SEQ_RANK, word);
      env.write(ADDR_SEQ_RANK, seq_rank(PRESETS, RANK_LOG2, take(word, 8, 6)));
      env.write(ADDR_SEQ_EARLY, seq_early(0, 1));
      owner = adapt ? "adaptation" : "host";
      tb_log::info({"ideal channel, four marked presets, ", owner, " ownership"});
    endtask

    task wait_locked(string what);
      bit seen;
      wait_state(SEQ_LOCKED, 6000, what, seen);
    endtask

    // Order of the next search: the scores of the last whole ranking, with
    // the preset that locked last in front
    task next_order(output int order[PRESETS]);
      int score[PRESETS];
      int state;
      int in_use;
      int last;
      bit last_valid;
      int seen[PRESETS];
      wait_locked("lock before the scores are read");
      read_scores(score);
      read_seq(state, in_use, last, last_valid, seen);
      if (!last_valid) tb_log::error("SEQ_STATUS.LAST_VALID is 0 after a lock");
      rank_order(score, last_valid, last, order);
    endtask

    // Relock from locked by command in cycle t, then a COEF_CMD write in
    // cycle t + offset. The thresholds go to 0 after the relock when the
    // search is to fail.
    task command_edge(int offset, int unsigned command, bit fail_search, output bit err,
                      output int loads);
      longint t;
      int     count;
      int     source;
      int     count_after;
      wait_locked("lock before a relock by command");
      read_coef_status(count, source);
      env.wait_apb();
      t = env.cycle + 3;
      relock_at(t);
      if (fail_search) set_thresh(0);
      write_at(t + offset, tb_regs::COEF_CMD, command, err);
      run_until(t + offset + 3);
      read_coef_status(count_after, source);
      loads = (count_after - count) & 'hffff;
      if (source != 1)
        tb_log::error($sformatf("COEF_STATUS.LAST_SOURCE %0d after the relock, expected 1", source));
      if (fail_search) set_thresh('hffff);
    endtask

    // Relock from locked by loss of signal, with a COEF_CMD write in the
    // first cycle of wait for signal. LOS windows of 16 vectors start at the
    // first vector after rst_n, a signal cut at the start of window w asserts
    // LOS in cycle w + 24, and the relock takes the edge ending that cycle.
    task los_edge(int unsigned command, output bit err, output int loads);
      int     window = 16;
      longint cut;
      longint start;
      int     count;
      int     source;
      int     count_after;
      int     state;
      wait_locked("lock before a relock by loss of signal");
      read_coef_status(count, source);
      env.wait_apb();
      cut   = release_cycle + ((env.cycle + 4 - release_cycle + window - 1) / window) * window;
      start = cut + window + 9;
      run_until(cut);
      tb_chan_set_los(1);
      write_at(start, tb_regs::COEF_CMD, command, err);
      run_until(start + 3);
      read_coef_status(count_after, source);
      loads = (count_after - count) & 'hffff;
      read_state(state);
      if (state != SEQ_WAIT_SIGNAL)
        tb_log::error($sformatf("no relock by loss of signal seen (state %s)", state_name(state)));
      if (source != 1)
        tb_log::error($sformatf("COEF_STATUS.LAST_SOURCE %0d after the relock, expected 1", source));
      tb_chan_set_los(0);
    endtask

    task expect_loads(int loads, int expected, string what);
      if (loads != expected)
        tb_log::error($sformatf("%s: %0d commits taken, expected %0d preset loads", what, loads,
                                expected));
    endtask

    // -------------------------------------------------------------------------
    // bank_hold
    // -------------------------------------------------------------------------
    // Host commit in a state reached by polling SEQ_STATUS. The state is read
    // again after the commit, so the commit is known to fall in it. Under
    // host ownership the shadow's marked tap is written first, which hold
    // must not refuse, so an accepted commit shows in the active bank.
    task commit_in_state(int target, string what);
      bit          seen;
      bit          hold;
      bit          refused;
      bit          err;
      int unsigned status;
      int unsigned irq_status;
      int          state;
      int          marker_before;
      int          marker_after;
      int          fresh = 40 + target;

      wait_state(target, 6000, what, seen);
      if (!seen) return;
      hold    = target inside {SEQ_WAIT_SIGNAL, SEQ_RANK, SEQ_FREQ_SEARCH, SEQ_PHASE_LOCK,
                               SEQ_TRAIN};
      refused = hold || adapt_owner;
      env.write(tb_regs::IRQ_STATUS, IRQ_REFUSE_MASK);
      env.read(tb_regs::STATUS, status);
      read_marker(tb_regs::ACTIVE_COEF, marker_before);
      env.write_check(tb_regs::SHADOW_COEF + 4 * MARK_TAP, fresh, adapt_owner,
                      {what, ", shadow write"});
      if (!adapt_owner) shadow[MARK_TAP] = fresh;
      env.write(tb_regs::COEF_CMD, COMMIT);
      err = env.apb.err;
      read_state(state);
      if (state != target) begin
        tb_log::error($sformatf("%s: sequencer left %s before the commit was judged (%s)", what,
                                state_name(target), state_name(state)));
        return;
      end

      tb_log::info($sformatf("%s: STATUS.SEQ_BANK %0b, commit pslverr %0b", what,
                             (status & ST_SEQ_BANK) != 0, err));
      if (((status & ST_SEQ_BANK) != 0) != hold)
        tb_log::error($sformatf("%s: STATUS.SEQ_BANK %0b, expected %0b", what,
                                (status & ST_SEQ_BANK) != 0, hold));
      if (err != refused)
        tb_log::error($sformatf("%s: host commit pslverr %0b, expected %0b", what, err, refused));
      env.run(4);
      env.read(tb_regs::IRQ_STATUS, irq_status);
      if (((irq_status & IRQ_REFUSE_MASK) != 0) != refused)
        tb_log::error($sformatf("%s: IRQ_STATUS.COEF_REFUSE %0b after a commit %s", what,
                                (irq_status & IRQ_REFUSE_MASK) != 0,
                                refused ? "refused" : "taken"));
      read_marker(tb_regs::ACTIVE_COEF, marker_after);
      if (!refused && marker_after != fresh)
        tb_log::error($sformatf("%s: active marker %0d after an accepted commit, shadow %0d",
                                what, marker_after, fresh));
      if (refused && (marker_after == fresh ||
                      (!(target inside {SEQ_RANK, SEQ_FREQ_SEARCH}) &&
                       marker_after != marker_before)))
        tb_log::error($sformatf("%s: active marker %0d after a refused commit, %0d before", what,
                                marker_after, marker_before));
    endtask

    // COMMIT with PUBLISH in a hold state is refused whole, and PUBLISH alone
    // is not. Staging differs from preset 3 only in the marked tap.
    task publish_in_search();
      bit seen;
      wait_state(SEQ_FREQ_SEARCH, 6000, "publish in the search", seen);
      if (!seen) return;
      env.write_check(tb_regs::STAGING_COEF + 4 * MARK_TAP, STAGING_MARK, 0,
                      "staging write in the search");
      env.write_check(tb_regs::COEF_CMD, COMMIT | PUBLISH | put(COEF_INDEX_LSB, 2, 3), 1,
                      "COMMIT and PUBLISH to index 3 in the search");
      expect_preset(3, sets[3][MARK_TAP], "refused COMMIT and PUBLISH");
      env.write_check(tb_regs::STAGING_COEF + 4 * MARK_TAP, sets[3][MARK_TAP], 0,
                      "staging write in the search");
      env.write_check(tb_regs::COEF_CMD, PUBLISH | put(COEF_INDEX_LSB, 2, 3), 0,
                      "PUBLISH alone in the search");
      expect_preset(3, sets[3][MARK_TAP], "PUBLISH alone in the search");
    endtask

    task hold_states();
      string owner = adapt_owner ? "adaptation" : "host";

      // Wait for signal, held by loss of signal, which is asserted before the
      // lane enable so the sequencer cannot pass through
      tb_chan_set_los(1);
      env.run(80);
      enable_lane();
      commit_in_state(SEQ_WAIT_SIGNAL, {"wait for signal, ", owner});

      // Ranking, then a search that fails on every preset
      set_thresh(0);
      tb_chan_set_los(0);
      commit_in_state(SEQ_RANK, {"preset ranking, ", owner});
      commit_in_state(SEQ_FREQ_SEARCH, {"frequency search, ", owner});
      publish_in_search();

      // Every window good from here to lock
      set_thresh('hffff);
      commit_in_state(SEQ_PHASE_LOCK, {"phase lock, ", owner});
      commit_in_state(SEQ_TRAIN, {"FFE training, ", owner});
      commit_in_state(SEQ_MLSE_ENABLE, {"MLSE enable, ", owner});
      commit_in_state(SEQ_LOCKED, {"locked, ", owner});
    endtask

    // Commits in the cycle of every kind of preset load, all refused
    task hold_edges();
      string owner = adapt_owner ? "adaptation" : "host";
      int    order[PRESETS];
      int    state;
      int    in_use;
      int    last;
      bit    last_valid;
      int    seen[PRESETS];
      int    loads;
      bit    err;
      string what;

      wait_locked("lock before the commits at preset loads");
      read_seq(state, in_use, last, last_valid, seen);
      if (!last_valid || last != in_use)
        tb_log::error($sformatf("locked with preset %0d in use, LAST %0d, LAST_VALID %0b", in_use,
                                last, last_valid));

      // First cycle of wait for signal, loading LAST
      what = {"commit in the first cycle of wait for signal, ", owner};
      los_edge(COMMIT, err, loads);
      if (!err) tb_log::error({what, ": accepted"});
      expect_active(sets[last][MARK_TAP], what);
      expect_loads(loads, 1, what);

      // SEQ_CMD.RELOCK in cycle t: wait for signal in t + 1, ranking from
      // t + 2 with slot i loading preset i, the search from t + 2 + 4 slots
      for (int i = 0; i <= PRESETS; i++) begin
        next_order(order);
        what = i < PRESETS ? $sformatf("commit at the start of ranking slot %0d, %s", i, owner) :
                             {"commit at the search start, ", owner};
        command_edge(2 + i * RANK_SLOT, COMMIT, 0, err, loads);
        if (!err) tb_log::error({what, ": accepted"});
        expect_active(sets[i < PRESETS ? i : order[0]][MARK_TAP], what);
        expect_loads(loads, 2 + i, what);
        if (i == PRESETS) begin
          read_seq(state, in_use, last, last_valid, seen);
          if (seen != order)
            tb_log::error($sformatf("%s: SEQ_STATUS.ORDER %s, expected %s", what,
                                    order_text(seen), order_text(order)));
        end
      end

      // Bin 0 of the second preset after the first one failed its search
      next_order(order);
      what = {"commit at the search start of the second preset, ", owner};
      command_edge(2 + PRESETS * RANK_SLOT + BANK_SEARCH, COMMIT, 1, err, loads);
      if (!err) tb_log::error({what, ": accepted"});
      expect_active(sets[order[1]][MARK_TAP], what);
      expect_loads(loads, PRESETS + 3, what);
    endtask

    // Under host ownership a new shadow set, written while the sequencer
    // holds the bank, reaches active through its commit at MLSE enable.
    // After lock a host commit is taken.
    task host_after_lock();
      int count;
      int source;
      int count_after;
      bit err;

      wait_locked("lock before the new shadow set");
      env.wait_apb();
      relock_at(env.cycle + 3);
      marker_set(SHADOW_MARK + 4, shadow);
      for (int k = 0; k < TAPS; k++)
        env.write_check(tb_regs::SHADOW_COEF + 4 * k, shadow[k] & 'h3ff, 0,
                        "shadow write while the sequencer holds the bank");
      wait_locked("lock with the new shadow set");
      read_coef_status(count, source);
      if (source != 2)
        tb_log::error($sformatf("LAST_SOURCE %0d at lock, expected the sequencer shadow commit",
                                source));
      check_bank(shadow, shadow_cursor, "shadow set committed at MLSE enable");

      env.write(tb_regs::SHADOW_COEF + 4 * MARK_TAP, SHADOW_MARK + 5);
      env.write_check(tb_regs::COEF_CMD, COMMIT, 0, "host commit in locked");
      env.run(4);
      read_coef_status(count_after, source);
      expect_active(SHADOW_MARK + 5, "host commit in locked");
      if (source != 3 || ((count_after - count) & 'hffff) != 1)
        tb_log::error($sformatf("host commit in locked: LAST_SOURCE %0d, %0d commits", source,
                                (count_after - count) & 'hffff));
    endtask

    task t_bank_hold();
      for (int owner = 0; owner < 2; owner++) begin
        bring_up_bank(owner);
        hold_states();
        hold_edges();
        if (!owner) host_after_lock();
        env.watch_pi = 0;
      end
    endtask

    // -------------------------------------------------------------------------
    // preset_list
    // -------------------------------------------------------------------------
    function int unsigned reset_of(string name, int unsigned placeholder);
      return tb_reg_addr(name) >= 0 ? tb_reg_reset(name, 0) : placeholder;
    endfunction

    task register_rw(string name, int addr, int unsigned mask, int unsigned reset);
      int unsigned value;
      env.read_check(addr, reset, {"reset value of ", name});
      repeat (3) begin
        value = tb_rand_u32();
        env.write_check(addr, value, 0, name);
        env.read_check(addr, value & mask, {name, " reads back"});
      end
      env.write(addr, reset);
    endtask

    task preset_registers();
      int unsigned word;

      env.read(ADDR_SEQ_RANK, word);
      if (take(word, 0, 3) != PRESETS)
        tb_log::error($sformatf("SEQ_RANK.COUNT resets to %0d, expected %0d", take(word, 0, 3),
                                PRESETS));
      register_rw("SEQ_RANK", ADDR_SEQ_RANK, 32'h0000_3ff7, reset_of("SEQ_RANK", RESET_SEQ_RANK));
      register_rw("SEQ_EARLY", ADDR_SEQ_EARLY, 32'h00ff_ffff,
                  reset_of("SEQ_EARLY", RESET_SEQ_EARLY));
      register_rw("PRESET_SEL", ADDR_PRESET_SEL, 32'h0000_0003, 0);

      // Scores and the new status fields are read-only and start at 0
      env.read_check(ADDR_SEQ_SCORE01, 0, "SEQ_SCORE01 after rst_n");
      env.read_check(ADDR_SEQ_SCORE23, 0, "SEQ_SCORE23 after rst_n");
      env.read_check(ADDR_SEQ_STATUS, 0, "SEQ_STATUS preset fields after rst_n", 32'hff07_3000);
      env.write_check(ADDR_SEQ_SCORE01, tb_rand_u32(), 1, "SEQ_SCORE01 write");
      env.write_check(ADDR_SEQ_SCORE23, tb_rand_u32(), 1, "SEQ_SCORE23 write");
    endtask

    task publish_each();
      int coef[TAPS];
      int cursor;

      for (int i = 0; i < PRESETS; i++) begin
        for (int k = 0; k < TAPS; k++) sets[i][k] = tb_rand_range(-512, 511);
        set_cursor[i] = tb_rand_range(0, TAPS - 1);
        publish_preset(sets[i], set_cursor[i], i);
      end
      for (int i = PRESETS - 1; i >= 0; i--) check_preset(i, sets[i], set_cursor[i], "publish");

      // Kept through rst_n, reset by presetn
      env.rst_n = 0;
      env.run(4);
      env.rst_n = 1;
      env.run(2);
      for (int i = 0; i < PRESETS; i++) check_preset(i, sets[i], set_cursor[i], "after rst_n");
      env.presetn = 0;
      env.run(4);
      env.presetn = 1;
      env.run(2);
      check_reset_presets("after presetn");

      // The other banks keep the identity reset
      marker_set(0, coef);
      cursor = 0;
      env.read_check(tb_regs::STAGING_COEF, coef[0], "staging tap 0 at reset");
      env.read_check(tb_regs::SHADOW_COEF, coef[0], "shadow tap 0 at reset");
      env.read_check(tb_regs::ACTIVE_CURSOR, cursor, "active cursor at reset");
    endtask

    // A publish in the cycle of a preset load of its index: the load takes
    // the set from before the publish, and the preset holds the new set
    task publish_edges();
      int order[PRESETS];
      int state;
      int in_use;
      int last;
      bit last_valid;
      int seen[PRESETS];
      int loads;
      bit err;
      int index;
      int fresh;

      for (int trial = 0; trial < 4; trial++) begin
        string what;
        wait_locked("lock before a publish at a preset load");
        read_seq(state, in_use, last, last_valid, seen);
        next_order(order);
        case (trial)
          0: index = 0;
          1: index = 2;
          2: index = order[0];
          default: index = last;
        endcase
        fresh = 20 + trial;
        env.write(tb_regs::STAGING_COEF + 4 * MARK_TAP, fresh);
        case (trial)
          0, 1: begin
            what = $sformatf("publish at the start of ranking slot %0d", index);
            command_edge(2 + index * RANK_SLOT, PUBLISH | put(COEF_INDEX_LSB, 2, index), 0, err,
                         loads);
          end
          2: begin
            what = "publish at the search start";
            command_edge(2 + PRESETS * RANK_SLOT, PUBLISH | put(COEF_INDEX_LSB, 2, index), 0, err,
                         loads);
          end
          default: begin
            what = "publish in the first cycle of wait for signal";
            los_edge(PUBLISH | put(COEF_INDEX_LSB, 2, index), err, loads);
          end
        endcase
        if (err) tb_log::error({what, ": refused"});
        expect_active(sets[index][MARK_TAP], what);
        expect_preset(index, fresh, what);
        sets[index][MARK_TAP] = fresh;
      end
    endtask

    // Ranking length for a COUNT and LOG2, from the relock by command
    task rank_length(int count, int log2, string what);
      int unsigned word;
      int          slots = count == 0 ? 1 : count > PRESETS ? PRESETS : count;
      int          half = log2 < 4 ? 4 : log2 > 10 ? 10 : log2;
      longint      t;
      longint      search;
      longint      end_seen;
      int          state;
      bit          ranked = 0;

      wait_locked({"lock before ", what});
      env.read(ADDR_SEQ_RANK, word);
      env.write(ADDR_SEQ_RANK, (word & ~32'hf7) | put(0, 3, count) | put(4, 4, log2));
      env.wait_apb();
      t = env.cycle + 3;
      relock_at(t);
      search = t + 2 + slots * (longint'(2) << half);
      run_until(t + 6);
      do begin
        read_state(state);
        if (state == SEQ_RANK) ranked = 1;
      end while (state inside {SEQ_RANK, SEQ_WAIT_SIGNAL, SEQ_LOCKED} &&
                 env.cycle < search + 100);
      end_seen = env.apb.access_cycle;
      tb_log::info($sformatf("%s: ranking %s, search seen %0d cycles after the relock",
                             what, ranked ? "seen" : "not seen", end_seen - t));
      if (ranked != (slots > 1))
        tb_log::error($sformatf("%s: preset ranking %s, COUNT acts as %0d", what,
                                ranked ? "seen" : "not seen", slots));
      if (slots > 1 && (end_seen < search || end_seen > search + 8))
        tb_log::error($sformatf("%s: ranking left %0d cycles after the relock, expected %0d", what,
                                end_seen - t, search - t));
      env.write(ADDR_SEQ_RANK, word);
    endtask

    // With every flag unreliable, each cycle adds 32 to the running window
    // count, so a bin with START windows behind it ends in the fourth cycle
    // of the next window, once the count passes 100
    task early_fail(int start_windows);
      int unsigned relocks;
      int unsigned relocks_now;
      int          bin_cycles = start_windows * (1 << tb_loops::FAST_WIN) + 4;
      longint      t;
      longint      relock;
      int          state;
      int          cause;
      int          bin_index;
      string       what = $sformatf("early fail after %0d windows", start_windows);

      wait_locked({"lock before ", what});
      set_rank_count(1);
      env.write(ADDR_SEQ_TIME, seq_time(8, 8, 8, 2));
      env.write(ADDR_SEQ_EARLY, seq_early(100, start_windows));
      read_relocks(relocks);
      env.wait_apb();
      t = env.cycle + 3;
      relock_at(t);
      set_thresh(0);
      relock = t + 2 + BANK_BINS * bin_cycles;
      do read_relocks(relocks_now);
      while (relocks_now < relocks + 2 && env.cycle < t + 600);
      read_status(state, cause, bin_index);
      tb_log::info($sformatf("%s: search relock seen %0d cycles after the command, expected %0d",
                             what, env.apb.access_cycle - t, relock - t));
      if (relocks_now < relocks + 2) tb_log::error({what, ": no relock after the search"});
      else if (env.apb.access_cycle < relock || env.apb.access_cycle > relock + 8)
        tb_log::error($sformatf("%s: search relock seen %0d cycles after the command, expected %0d",
                                what, env.apb.access_cycle - t, relock - t));
      if (cause != CAUSE_SEARCH)
        tb_log::error($sformatf("%s: relock cause %0d, expected %0d", what, cause, CAUSE_SEARCH));
      env.write(ADDR_SEQ_EARLY, seq_early(0, 1));
      fast_config(BANK_DWELL, 8, 8, 2, 'hffff, BANK_BINS);
      set_rank_count(PRESETS);
    endtask

    // Scores and order after a ranking on the short channel, first without
    // a lock since rst_n and then after one
    task ranking_on_channel();
      int  score[PRESETS];
      int  order[PRESETS];
      int  state;
      int  in_use;
      int  last;
      bit  last_valid;
      bit  seen;
      bit  locked;
      bit  ranked;

      bring_up(0, 0.0, 1, 1);
      enable_lane();
      for (int pass = 0; pass < 2; pass++) begin
        string what = pass ? "ranking after a lock" : "first ranking";
        ranked = 0;
        do begin
          read_state(state);
          if (state == SEQ_RANK) ranked = 1;
        end while (state inside {SEQ_DISABLED, SEQ_WAIT_SIGNAL, SEQ_RANK} &&
                   env.cycle - enable_cycle < LOCK_LIMIT);
        if (!ranked) tb_log::error({what, ": SEQ_STATUS.STATE never read 7"});
        read_scores(score);
        read_seq(state, in_use, last, last_valid, order);
        if (pass == 0 && last_valid) tb_log::error("LAST_VALID set before any lock");
        if (pass == 1 && !last_valid) tb_log::error("LAST_VALID clear after a lock");
        check_order(score, last_valid, last, order, what);
        if (state == SEQ_FREQ_SEARCH && in_use != order[0])
          tb_log::error($sformatf("%s: preset %0d in use at the search start, order[0] %0d", what,
                                  in_use, order[0]));

        if (pass == 0) begin
          wait_lock(LOCK_LIMIT, enable_cycle, "lock after the first ranking", locked);
          if (!locked) return;
          read_seq(state, in_use, last, last_valid, order);
          tb_log::info($sformatf("locked with preset %0d", in_use));
          if (!last_valid || last != in_use)
            tb_log::error($sformatf("locked with preset %0d, LAST %0d, LAST_VALID %0b", in_use,
                                    last, last_valid));
          env.write(ADDR_SEQ_CMD, 1);
          enable_cycle = env.apb.access_cycle;
          env.run(8);
        end
      end
    endtask

    // Lock with preset j: the search fails until the preset at j's place in
    // the order starts, and every window is good from then on
    task lock_each();
      int     order[PRESETS];
      int     place;
      int     state;
      int     in_use;
      int     last;
      bit     last_valid;
      int     seen[PRESETS];
      longint t;
      bit     err;

      for (int j = 0; j < PRESETS; j++) begin
        wait_locked($sformatf("lock before the lock with preset %0d", j));
        next_order(order);
        place = 0;
        foreach (order[i]) if (order[i] == j) place = i;
        env.wait_apb();
        t = env.cycle + 3;
        relock_at(t);
        set_thresh(0);
        write_at(t + 3 + PRESETS * RANK_SLOT + place * BANK_SEARCH, ADDR_SEQ_LOCK,
                 seq_lock(tb_loops::FAST_WIN, 'hffff, 255), err);
        wait_locked($sformatf("lock with preset %0d", j));
        read_seq(state, in_use, last, last_valid, seen);
        tb_log::info($sformatf("order %s, preset %0d in place %0d, locked with preset %0d",
                               order_text(order), j, place, last));
        if (!last_valid || last != j || in_use != j)
          tb_log::error($sformatf("locked with preset %0d in use, LAST %0d (valid %0b), expected %0d",
                                  in_use, last, last_valid, j));
      end
    endtask

    task t_preset_list();
      open(3, -1.0, 0.0);
      reset_lane(0);
      preset_registers();
      check_reset_presets("reset");
      publish_each();

      bring_up_bank(0);
      enable_lane();
      publish_edges();
      lock_each();
      rank_length(0, RANK_LOG2, "COUNT 0");
      rank_length(2, 0, "COUNT 2, LOG2 0");
      rank_length(7, 4, "COUNT 7, LOG2 4");
      rank_length(2, 15, "COUNT 2, LOG2 15");
      early_fail(1);
      early_fail(3);
      env.watch_pi = 0;

      ranking_on_channel();
    endtask

    // -------------------------------------------------------------------------
    // adapt_mu_write
    // -------------------------------------------------------------------------
    // ADAPT_CTRL rewritten every other cycle with other steps, while the
    // engine updates. The steps stay in a range the acquisition survives.
    task write_burst(int unsigned base, int writes, string what);
      int unsigned value;
      for (int i = 0; i < writes; i++) begin
        value = base & ~32'h00ff_fff3;
        value |= put(1, 1, tb_rand_chance(80));
        value |= put(4, 4, tb_rand_range(10, 14));
        value |= put(8, 4, tb_rand_range(5, 8));
        value |= put(12, 4, tb_rand_range(6, 9));
        value |= put(16, 4, tb_rand_range(0, 4));
        value |= put(20, 4, tb_rand_range(2, 4));
        if (i % 8 == 7) env.run(tb_rand_range(1, 40));
        env.write(ADDR_ADAPT_CTRL, value);
      end
      env.write(ADDR_ADAPT_CTRL, base);
      tb_log::info($sformatf("%s: %0d ADAPT_CTRL writes", what, writes));
    endtask

    function int sample_at(longint vector, int position);
      while (position < 0) begin
        position += LANES;
        vector--;
      end
      while (position >= LANES) begin
        position -= LANES;
        vector++;
      end
      if (!env.adc_in.exists(vector)) return 0;
      return $signed(env.adc_in[vector][SAMPLE_W*position+:SAMPLE_W]);
    endfunction

    // Error sign and window of the update made at the edge ending cycle c
    function void update_of(longint c, int level, int target_alpha, int cursor, output int s,
                            output int w[TAPS]);
      longint v = c - 60;
      int     p = env.level_used[c];
      int     y = $signed(env.late_y[c][Y_W*p+:Y_W]);
      int     a = 2 * int'(env.late_sym[c][2*p+:2]) - 3;
      int     a1 = 2 * int'(env.late_sym[c][2*(p-1)+:2]) - 3;
      int     t = (level * (256 * a + target_alpha * a1) + 128) >>> 8;
      s = y > t ? 1 : y < t ? -1 : 0;
      for (int k = 0; k < TAPS; k++) w[k] = sample_at(v, p + cursor - k);
    endfunction

    // Two running cycles, t + 1 and t + 2, with MU at 0 from t + 1. The tap
    // step is registered, so the update of t + 1 still takes MU 15 and only
    // that of t + 2 moves each tap by a whole s w[k]. Taps C - 1 and C never
    // move. The result is read from the next commit of the engine, with the
    // small MU 15 steps before and after inside the tolerance.
    task mu_offset_trial(int unsigned quiet, output bit decided);
      int unsigned word;
      int          taps_before[TAPS];
      int          taps_after[TAPS];
      int          cursor;
      int          level;
      int          level_after;
      int          target_alpha;
      int          s1;
      int          s2;
      int          w1[TAPS];
      int          w2[TAPS];
      int          count;
      int          count_after;
      int          source;
      int          off_h1 = 0;
      int          off_h0 = 0;
      longint      t;
      longint      start;
      bit          err;

      decided = 0;
      env.write(ADDR_ADAPT_CTRL, quiet & ~ADAPT_FREEZE);
      env.run(300);
      env.write(ADDR_ADAPT_CTRL, quiet);
      env.run(8);
      env.read(tb_regs::ACTIVE_CURSOR, word);
      cursor = word;
      for (int k = 0; k < TAPS; k++) begin
        env.read(tb_regs::ACTIVE_COEF + 4 * k, word);
        taps_before[k] = $signed(word);
      end
      env.read(ADDR_ADAPT_TARGET, word);
      level        = take(word, 0, 9);
      target_alpha = take(word, 16, 8);

      env.late_y.delete();
      env.late_sym.delete();
      env.adc_in.delete();
      env.level_used.delete();
      env.record = 1;
      env.run(80);
      env.wait_apb();
      t = env.cycle + 3;
      write_at(t, ADDR_ADAPT_CTRL, quiet & ~ADAPT_FREEZE & ~32'hf0, err);
      write_at(t + 2, ADDR_ADAPT_CTRL, quiet, err);
      env.run(2);
      env.record = 0;
      env.read(ADDR_ADAPT_TARGET, word);
      level_after = take(word, 0, 9);

      // The engine runs again at MU 15 until one of its commits is taken
      read_coef_status(count, source);
      env.write(ADDR_ADAPT_CTRL, quiet & ~ADAPT_FREEZE);
      start = env.cycle;
      do read_coef_status(count_after, source);
      while (count_after == count && env.cycle - start < 400);
      env.write(ADDR_ADAPT_CTRL, quiet);
      if (count_after == count || source != 4) begin
        tb_log::error("MU offset trial: no commit of the engine after the writes");
        return;
      end
      for (int k = 0; k < TAPS; k++) begin
        env.read(tb_regs::ACTIVE_COEF + 4 * k, word);
        taps_after[k] = $signed(word);
      end
      if (level_after != level) begin
        tb_log::info($sformatf("MU offset trial: L moved from %0d to %0d, trial not judged", level,
                               level_after));
        return;
      end
      if (!env.late_y.exists(t + 1) || !env.late_y.exists(t + 2)) begin
        tb_log::error("MU offset trial: no late-tap vector recorded at the updates");
        return;
      end

      update_of(t + 1, level, target_alpha, cursor, s1, w1);
      update_of(t + 2, level, target_alpha, cursor, s2, w2);
      for (int k = 0; k < TAPS; k++) begin
        int moved = taps_after[k] - taps_before[k];
        int h1 = -s2 * w2[k];
        int h0 = -s1 * w1[k] - s2 * w2[k];
        if (k == cursor || k == cursor - 1) h1 = 0;
        if (k == cursor || k == cursor - 1) h0 = 0;
        if (moved - h1 > 2 || h1 - moved > 2) begin
          off_h1++;
          if (off_h1 <= 4)
            tb_log::info($sformatf("tap %0d moved %0d, registered step gives %0d, unregistered %0d",
                                   k, moved, h1, h0));
        end
        if (moved - h0 > 2 || h0 - moved > 2) off_h0++;
      end
      tb_log::figure($sformatf("MU offset trial: s %0d then %0d, %0d taps off the registered step, %0d off the unregistered one",
                               s1, s2, off_h1, off_h0));
      if (off_h1 != 0)
        tb_log::error($sformatf("MU written in cycle %0d: %0d taps moved unlike a step with MU of the cycle before",
                                t, off_h1));
      decided = off_h1 == 0 && off_h0 != 0;
    endtask

    task t_adapt_mu_write();
      int unsigned base;
      int unsigned quiet;
      bit          seen;
      bit          locked;
      bit          decided = 0;

      bring_up(0, 0.0, 1, 1);
      env.read(ADDR_ADAPT_CTRL, base);
      enable_lane();

      // FFE training, then the acquisition gear of MLSE enable
      wait_state(SEQ_TRAIN, LOCK_LIMIT, "training", seen);
      if (seen) write_burst(base, 24, "FFE training");
      wait_state(SEQ_MLSE_ENABLE, LOCK_LIMIT, "MLSE enable", seen);
      if (seen) begin
        env.run(200);
        write_burst(base, 24, "acquisition gear");
      end
      wait_lock(LOCK_LIMIT, enable_cycle, "adapt_mu_write acquisition", locked);
      if (!locked) return;
      write_burst(base, 24, "locked");

      // One step at MU 0, with alpha, the dither and LA as still as they go
      quiet = (base & ~32'h0000_fff6) | ADAPT_FREEZE | put(4, 4, 15) | put(8, 4, 8) |
          put(12, 4, 6);
      for (int trial = 0; trial < 3 && !decided; trial++) mu_offset_trial(quiet, decided);
      if (!decided) tb_log::info("MU offset trials did not tell the two timings apart");
    endtask

    // -------------------------------------------------------------------------
    // acq_rank_fail
    // -------------------------------------------------------------------------
    // Acquisition from the cold-start settings under adaptation ownership,
    // in which the first preset of the order fails its search and a later
    // one locks. The run is taken from the model's acquisition sweep.
    task t_acq_rank_fail(int profile, real offset, real phase);
      int  score[PRESETS];
      int  order[PRESETS];
      int  state;
      int  in_use;
      int  last;
      bit  last_valid;
      int  previous = -1;
      int  tried[$];
      bit  locked = 0;
      bit  searching = 0;

      bring_up(profile, offset, 1);
      if (phase >= 0.0) begin
        start_phase = phase;
        tb_loops_set_phase(phase);
      end
      tb_log::info($sformatf("start phase %.3f UI, channel seed %0d", start_phase, seed));
      enable_lane();

      // SEQ_STATUS is followed until lock. Every ranking restarts the list of
      // presets tried.
      do begin
        read_seq(state, in_use, last, last_valid, order);
        if (state == SEQ_RANK) searching = 0;
        if (state == SEQ_FREQ_SEARCH && !searching) begin
          searching = 1;
          tried.delete();
          previous = -1;
          read_scores(score);
          check_order(score, last_valid, last, order, "ranking");
        end
        // SEQ_STATUS.PRESET follows a load request one cycle later, so the
        // last ranking slot can still show in the first read of the search
        if (searching && state == SEQ_FREQ_SEARCH && in_use != previous &&
            (tried.size() > 0 || in_use == order[0])) begin
          tried.push_back(in_use);
          previous = in_use;
        end
        locked = state == SEQ_LOCKED;
      end while (!locked && env.cycle - enable_cycle < LOCK_LIMIT);
      if (!locked) begin
        tb_log::error($sformatf("acq_rank_fail: no lock within %0d cycles", LOCK_LIMIT));
        return;
      end
      lock_cycle = env.apb.access_cycle;
      read_relocks(relocks_at_lock);
      tb_log::figure($sformatf("lock cycle %0d", lock_cycle - enable_cycle));
      tb_log::info($sformatf("order %s, %0d presets searched, locked with preset %0d",
                             order_text(order), tried.size(), last));

      if (tried.size() < 2 || last == order[0])
        tb_log::error($sformatf("the run locked with preset %0d, order[0] %0d, after searching %0d presets, so no failed first preset was seen",
                                last, order[0], tried.size()));
      foreach (tried[j])
        if (j < PRESETS && tried[j] != order[j])
          tb_log::error($sformatf("preset %0d searched in place %0d of the order %s", tried[j], j,
                                  order_text(order)));
      if (!last_valid || tried.size() == 0 || last != tried[tried.size()-1])
        tb_log::error($sformatf("LAST %0d (valid %0b) is not the preset searched last", last,
                                last_valid));

      check_freq(offset, "after lock");
      measure_data(1000000, "after lock", 1.0e-3);
      check_still_locked("after the BER window");
    endtask

    // -------------------------------------------------------------------------
    // rank_order_short
    // -------------------------------------------------------------------------
    // Order of a ranking of COUNT presets: the ranked ones in ascending
    // score with ties to the lower index, the others after them by index
    function void short_order(int score[PRESETS], int count, output int order[PRESETS]);
      for (int i = 0; i < PRESETS; i++) order[i] = i;
      for (int i = 1; i < count; i++) begin
        int j = i;
        while (j > 0 && score[order[j-1]] > score[i]) begin
          order[j] = order[j-1];
          j--;
        end
        order[j] = i;
      end
    endfunction

    // Steps one cycle with a SEQ_STATUS read kept in flight. The lane state
    // is that of a read whose access phase was the cycle just run (-1 when
    // none was), and the model state is that of the cycle to come.
    task status_step(output int lane_state, output int model_state);
      if (!env.apb.busy()) env.apb.start(0, ADDR_SEQ_STATUS, 0, 0);
      env.step();
      lane_state = -1;
      if (env.apb.done && env.apb.access_cycle == env.cycle - 1)
        lane_state = take(env.apb.rdata, 0, 3);
      model_state = tb_bt_seq_state();
    endtask

    // Ranking of four slots of 128 cycles cut to two by a COUNT write in the
    // second half of slot 2. Every sample is random, so the lock test counts
    // in every slot and preset 2 leaves ranking with a partial score.
    localparam int SHORT_LOG2 = 6;
    localparam int SHORT_STEP = 8;

    task t_rank_order_short();
      int          score[PRESETS];
      int          order[PRESETS];
      int          expected[PRESETS];
      int          state;
      int          model_state;
      int          in_use;
      int          last;
      bit          last_valid;
      longint      rank_start;
      longint      written;
      bit          err;

      open(3, -1.0, 0.0);
      env.adc.noise_span = 100;
      reset_lane(0);

      // Registers
      env.write(tb_regs::LOS_THRESH, tb_regs::field("LOS_THRESH.LOW", COLD_LOS_LOW) |
                tb_regs::field("LOS_THRESH.HIGH", COLD_LOS_HIGH));
      env.write(tb_regs::LOS_TIME, tb_regs::field("LOS_TIME.WIN_LOG2", 3) |
                tb_regs::field("LOS_TIME.ASSERT_COUNT", 1) |
                tb_regs::field("LOS_TIME.RELEASE_COUNT", 1));
      env.write(ADDR_SEQ_LOCK, seq_lock(4, 100, 16));
      env.write(ADDR_SEQ_RANK, seq_rank(PRESETS, SHORT_LOG2, SHORT_STEP));
      env.write(ADDR_SEQ_EARLY, seq_early(0, 0));
      env.write(ADDR_CDR_CTRL, cdr_ctrl(1, 2, 32));
      env.write(ADDR_SEQ_CTRL, seq_ctrl(1, 1) | put(3, 1, 1));
      env.write(tb_regs::CTRL, LANE_EN);
      enable_cycle = env.apb.access_cycle;

      // First cycle of ranking
      while (tb_bt_seq_state() != SEQ_RANK && env.cycle - enable_cycle < 2000) env.step();
      rank_start = env.cycle;
      read_state(state);
      if (state != SEQ_RANK) begin
        tb_log::error($sformatf("no preset ranking within 2000 cycles of the enable (state %s)",
                                state_name(state)));
        return;
      end

      // COUNT 2 in the second half of slot 2
      written = rank_start + tb_rand_range(335, 380);
      write_at(written, ADDR_SEQ_RANK, seq_rank(2, SHORT_LOG2, SHORT_STEP), err);
      model_state = tb_bt_seq_state();
      if (model_state != SEQ_RANK)
        tb_log::error($sformatf("model in %s in the cycle after the COUNT write, expected ranking",
                                state_name(model_state)));
      status_step(state, model_state);
      env.wait_apb();
      state = take(env.apb.rdata, 0, 3);
      tb_log::info($sformatf("COUNT 2 written at ranking timer %0d, %s read %0d cycles after it",
                             written - rank_start, state_name(state),
                             env.apb.access_cycle - written));
      if (model_state != SEQ_FREQ_SEARCH)
        tb_log::error($sformatf("model in %s two cycles after the COUNT write, expected frequency search",
                                state_name(model_state)));
      if (state != SEQ_FREQ_SEARCH)
        tb_log::error($sformatf("SEQ_STATUS.STATE %s two cycles after the COUNT write, expected frequency search",
                                state_name(state)));

      // Scores and order in the search
      env.run(8);
      read_scores(score);
      read_seq(state, in_use, last, last_valid, order);
      short_order(score, 2, expected);
      tb_log::info($sformatf("scores %0d %0d %0d %0d, order %s, preset %0d in use", score[0],
                             score[1], score[2], score[3], order_text(order), in_use));
      if (state != SEQ_FREQ_SEARCH)
        tb_log::error($sformatf("scores read in %s, expected frequency search", state_name(state)));
      if (score[2] == 0) tb_log::error("preset 2 left ranking with no partial score");
      if (score[3] != 0) tb_log::error($sformatf("unranked preset 3 has score %0d", score[3]));
      if (last_valid) tb_log::error("LAST_VALID set before any lock");
      if (order != expected)
        tb_log::error($sformatf("SEQ_STATUS.ORDER %s, expected %s", order_text(order),
                                order_text(expected)));
      if (in_use != expected[0])
        tb_log::error($sformatf("preset %0d in use in the search, expected %0d", in_use,
                                expected[0]));
    endtask

    // -------------------------------------------------------------------------
    // gear_time_write
    // -------------------------------------------------------------------------
    // GEAR_TIME cleared in MLSE enable after the counter has taken it. The
    // counter keeps its load, so MLSE enable still waits for the gear.
    localparam int GEAR_UNITS    = 2;
    localparam int LOCK_WIN_LOG2 = 4;
    localparam int MLSE_FILL     = 64;

    task t_gear_time_write();
      int unsigned gear_ctrl;
      int unsigned status;
      int unsigned relocks;
      int unsigned relocks_after;
      int          state;
      int          lane_state;
      int          model_state;
      longint      entry_model = -1;
      longint      entry_lane = -1;
      longint      lock_model = -1;
      longint      lock_lane = -1;
      longint      written;
      longint      last_window;
      longint      expected;
      bit          err;

      bring_up(0, 0.0, 1, 1);
      env.write(tb_regs::LOS_TIME, tb_regs::field("LOS_TIME.WIN_LOG2", 3) |
                tb_regs::field("LOS_TIME.ASSERT_COUNT", 1) |
                tb_regs::field("LOS_TIME.RELEASE_COUNT", 1));
      env.write(ADDR_SEQ_LOCK, seq_lock(LOCK_WIN_LOG2, 245));
      env.write(ADDR_SEQ_TIME, seq_time(3, 1, 2, 1));
      set_rank_count(1);
      gear_ctrl = (tb_reg_reset("ADAPT_CTRL", 0) & ~GEAR_TIME_MASK) | put(24, 8, GEAR_UNITS);
      env.write(ADDR_ADAPT_CTRL, gear_ctrl);
      enable_lane();

      // First cycle of MLSE enable
      while ((entry_model < 0 || entry_lane < 0) && env.cycle - enable_cycle < LOCK_LIMIT) begin
        status_step(lane_state, model_state);
        if (entry_model < 0 && model_state == SEQ_MLSE_ENABLE) entry_model = env.cycle;
        if (entry_lane < 0 && lane_state == SEQ_MLSE_ENABLE) entry_lane = env.cycle - 1;
      end
      if (entry_model < 0 || entry_lane < 0) begin
        tb_log::error($sformatf("MLSE enable not reached within %0d cycles of the enable",
                                LOCK_LIMIT));
        return;
      end
      env.wait_apb();
      tb_log::info($sformatf("MLSE enable from cycle %0d, first read %0d cycles after the enable",
                             entry_model - enable_cycle, entry_lane - enable_cycle));

      // GEAR_TIME 0 inside the gear
      written = entry_model + tb_rand_range(20, 150);
      write_at(written, ADDR_ADAPT_CTRL, gear_ctrl & ~GEAR_TIME_MASK, err);
      if (err) tb_log::error("ADAPT_CTRL write in MLSE enable refused");
      tb_log::info($sformatf("GEAR_TIME 0 written %0d cycles into MLSE enable", written - entry_model));

      // Locked, or a relock
      while ((lock_model < 0 || lock_lane < 0) && env.cycle - entry_model < 4000) begin
        status_step(lane_state, model_state);
        if (lock_model < 0 && model_state == SEQ_LOCKED) lock_model = env.cycle;
        if (lock_lane < 0 && lane_state == SEQ_LOCKED) lock_lane = env.cycle - 1;
        if (lane_state == SEQ_WAIT_SIGNAL) break;
      end
      env.wait_apb();

      // Path move after the fill, then the first window that ends out of the gear
      last_window = entry_model + MLSE_FILL - 1 + (1 << LOCK_WIN_LOG2);
      while (last_window < entry_model + 1 + 256 * GEAR_UNITS) last_window += 1 << LOCK_WIN_LOG2;
      expected = last_window + 1 - entry_model;
      tb_log::info($sformatf("locked %0d cycles after the start of MLSE enable (reads %0d), expected %0d",
                             lock_model - entry_model, lock_lane - entry_lane, expected));
      if (lock_lane < 0) begin
        read_state(state);
        tb_log::error($sformatf("no lock within 4000 cycles of MLSE enable (state %s)",
                                state_name(state)));
        return;
      end
      if (lock_model - entry_model != expected)
        tb_log::error($sformatf("model in MLSE enable for %0d cycles, expected %0d",
                                lock_model - entry_model, expected));
      if (lock_lane - entry_lane > expected + 1 || lock_lane - entry_lane < expected - 1)
        tb_log::error($sformatf("SEQ_STATUS reads MLSE enable for %0d cycles, expected %0d within a read",
                                lock_lane - entry_lane, expected));

      // Lock kept
      read_relocks(relocks);
      env.run(2000);
      env.read(tb_regs::STATUS, status);
      read_relocks(relocks_after);
      if (!(status & ST_LOCKED) || relocks_after != relocks)
        tb_log::error($sformatf("lock lost after MLSE enable, %0d relocks",
                                relocks_after - relocks));
    endtask
  endclass

endpackage
