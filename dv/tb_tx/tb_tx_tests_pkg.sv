// =============================================================================
// tb_tx_tests_pkg.sv : transmit lane tests
// =============================================================================

`timescale 1ns / 10ps

package tb_tx_tests_pkg;

  import tb_tx_pkg::*;

  class tb_tx_runner;
    tx_vif_t      vif;
    tb_tx_env     env;
    string        test;
    int unsigned  seed;

    // Lane state as the test set it
    int           source;
    int           precode;

    // Actions of the random traffic, by weight
    int           weight_idle;
    int           weight_access;
    int           weight_source;
    int           weight_apply;
    int           weight_ffe;
    int           weight_pd;
    int           weight_pending;
    int           weight_valid;
    int           weight_enable;
    int           weight_rst_n;
    int           weight_presetn;
    int           weight_clear;
    int           sources_allowed[$];
    bit           quiet_access;

    // Events seen by the test
    int           commits_refused;
    int           shadow_refused;
    int           rst_n_pulses;
    int           presetn_pulses;
    int           source_changes;
    int           commits;
    int           commits_before_reset;

    function new(tx_vif_t vif);
      longint limit = 100000;
      this.vif = vif;
      void'($value$plusargs("TIMEOUT=%d", limit));
      env = new(vif, limit);
      env.trace = $test$plusargs("TRACE");
    endfunction

    // -------------------------------------------------------------------------
    // Entry
    // -------------------------------------------------------------------------
    task run();
      seed = 1;
      if (!$value$plusargs("TEST=%s", test)) test = "";
      void'($value$plusargs("SEED=%d", seed));
      tb_rand_seed(seed);
      $display("INFO    test %s, seed %0d, lane width %0d", test, seed, LANES);
      if (env.model == null) begin
        $display("ERROR   the transmit model did not open at width %0d", LANES);
        $display("TEST FAILED");
        $fatal(1, "no model");
      end

      fork
        env.dog.run();
      join_none

      case (test)
        "tx_stream":        t_stream();
        "tx_prbs":          t_prbs();
        "tx_pattern":       t_pattern();
        "tx_cursor":        t_cursor();
        "tx_commit":        t_commit();
        "tx_regs":          t_regs();
        "tx_underflow":     t_underflow();
        "tx_source":        t_source();
        "tx_enable":        t_enable();
        "tx_reset_lane":    t_reset_lane();
        "tx_reset_regs":    t_reset_regs();
        "tx_mixed":         t_mixed();
        "tx_source_codes":  t_source_codes();
        "tx_pending_strobes": t_pending_strobes();
        "tx_ffe_codes":     t_ffe_codes();
        "tx_commit_timing": t_commit_timing();
        "tx_underflow_timing": t_underflow_timing();
        "tx_apply_timing":  t_apply_timing();
        "tx_throughput":    t_throughput();
        "tx_latency":       t_latency();
        "tx_dac_linearity": t_dac_linearity();
        default:            tb_log::error($sformatf("unknown test '%s'", test));
      endcase
      finish();
    endtask

    task finish();
      if (env.cycle == 0) begin
        $display("TEST FAILED");
        $fatal(1, "test '%s' ran no cycle", test);
      end
      env.run(LATENCY + 4);
      $display("SUMMARY cycles compared %0d, live DAC vectors %0d, beats %0d",
               env.cycles_compared, env.vectors_live, env.stream.beats);
      $display("SUMMARY APB accesses compared %0d, refused %0d, cycles with irq %0d",
               env.apb_compared, env.refused, env.irq_cycles);
      $display("SUMMARY commits %0d, refused commits %0d, refused shadow writes %0d, source changes %0d",
               commits, commits_refused, shadow_refused, source_changes);
      $display("SUMMARY rst_n pulses %0d, presetn pulses %0d, commits just before rst_n %0d",
               rst_n_pulses, presetn_pulses, commits_before_reset);
      $display("SUMMARY model mismatches %0d, errors %0d", env.mismatches, tb_log::errors);
      if (env.vectors_live == 0 && test != "tx_regs") tb_log::error("no live DAC vector was compared");
      if (tb_log::errors == 0) $display("TEST PASSED");
      else begin
        $display("TEST FAILED");
        $fatal(1, "%0d errors", tb_log::errors);
      end
      $finish;
    endtask

    // -------------------------------------------------------------------------
    // Lane set-up
    // -------------------------------------------------------------------------
    task start(int first_source = SOURCE_STREAM, int first_precode = 0);
      env.stream.valid_percent = 100;
      env.reset_both(tb_rand_range(4, 8));
      env.run(tb_rand_range(1, 4));
      set_source(first_source, first_precode);
      enable(1);
    endtask

    task enable(bit on);
      env.write(REG_CTRL, on ? CTRL_LANE_EN : 0);
    endtask

    task set_source(int new_source, int new_precode);
      env.write(REG_ENC_CTRL, new_source | (new_precode << 4));
      env.write(REG_UPDATE, UPDATE_APPLY);
      if (new_source != source) source_changes++;
      source  = new_source;
      precode = new_precode;
    endtask

    // Taps and breakpoints take the low 9 bits of a write
    task load_ffe(int cursor, int taps[TAPS]);
      env.write(REG_FFE_SHADOW_CURSOR, cursor);
      for (int tap = 0; tap < TAPS; tap++) env.write(REG_FFE_SHADOW_COEF + 4 * tap, taps[tap]);
    endtask

    task load_pd(int table_codes[PD_POINTS]);
      for (int point = 0; point < PD_POINTS; point++)
        env.write(REG_PD_SHADOW + 4 * point, table_codes[point]);
    endtask

    task commit(int unsigned banks);
      env.write(REG_COMMIT, banks);
      if (env.apb.err) commits_refused++;
      else commits++;
    endtask

    task wait_commits();
      int unsigned status;
      int          polls = 0;
      do begin
        env.read(REG_COMMIT_STATUS, status);
        polls++;
      end while ((status & 3) != 0 && polls < 20);
      if ((status & 3) != 0) tb_log::error("commit still pending after 20 reads");
    endtask

    // The main tap is kept large and random taps beside it small, unless
    // saturation is asked for
    function void random_ffe(output int cursor, output int taps[TAPS], input bit saturate = 0,
                             input int fixed_cursor = -1);
      cursor = fixed_cursor >= 0 ? fixed_cursor : tb_rand_range(0, TAPS - 1);
      for (int tap = 0; tap < TAPS; tap++)
        taps[tap] = saturate ? tb_rand_range(-256, 255) : tb_rand_range(-24, 24);
      taps[cursor] = saturate ? tb_rand_range(-256, 255) : tb_rand_range(96, 200);
    endfunction

    function void identity_pd(output int table_codes[PD_POINTS]);
      for (int point = 0; point < PD_POINTS; point++) table_codes[point] = -128 + 16 * point;
    endfunction

    function void random_pd(output int table_codes[PD_POINTS], input bit wild = 0);
      for (int point = 0; point < PD_POINTS; point++)
        table_codes[point] = wild ? tb_rand_range(-256, 255)
                                  : -128 + 16 * point + tb_rand_range(-12, 12);
    endfunction

    // -------------------------------------------------------------------------
    // Random register access
    // -------------------------------------------------------------------------
    // A mapped word, an array entry or an unmapped word. The low address bits
    // are random, because the lane ignores them.
    function int random_address();
      int addr;
      case (tb_rand_range(0, 9))
        0, 1, 2, 3: begin
          int singles[17] = '{REG_ID, REG_CTRL, REG_ENC_CTRL, REG_UPDATE, REG_STATUS,
                              REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_INFO, REG_UNDERFLOWS,
                              REG_UNDERFLOW_CTRL, REG_PRBS_SEED, REG_PATTERN_LO,
                              REG_PATTERN_HI, REG_COMMIT, REG_COMMIT_STATUS,
                              REG_FFE_SHADOW_CURSOR, REG_FFE_ACTIVE_CURSOR};
          addr = singles[tb_rand_range(0, 16)];
        end
        4:       addr = REG_FFE_SHADOW_COEF + 4 * tb_rand_range(0, TAPS - 1);
        5:       addr = REG_FFE_ACTIVE_COEF + 4 * tb_rand_range(0, TAPS - 1);
        6:       addr = REG_PD_SHADOW + 4 * tb_rand_range(0, PD_POINTS - 1);
        7:       addr = REG_PD_ACTIVE + 4 * tb_rand_range(0, PD_POINTS - 1);
        default: do addr = tb_rand_range(0, 'hFFF) & 'hFFC; while (mapped(addr));
      endcase
      return addr | tb_rand_range(0, 3);
    endfunction

    // Field values are drawn near their edges, so that refused writes (source
    // 3, seed 0) come up. A quiet access only reads the control, commit and
    // FFE shadow registers.
    task random_access(bit quiet = 0);
      int          addr;
      int unsigned data;
      bit [3:0]    strb;
      int          word;

      addr = random_address();
      word = addr & 'hFFC;
      data = tb_rand_u32();
      strb = tb_rand_chance(50) ? 4'hf : 4'(tb_rand_u32());
      if (word == REG_ENC_CTRL) data = tb_rand_range(0, 3) | (tb_rand_range(0, 1) << 4) | (data & 'hFFE0_0000);
      if (word == REG_PRBS_SEED && tb_rand_chance(20)) data = data & 'h8000_0000;
      if (word == REG_CTRL) data = data | CTRL_LANE_EN;
      if (quiet && word inside {REG_CTRL, REG_ENC_CTRL, REG_UPDATE, REG_COMMIT}) begin
        env.read(addr, data);
        return;
      end
      if (quiet && word >= REG_FFE_SHADOW_CURSOR && word < REG_FFE_ACTIVE_COEF) begin
        env.read(addr, data);
        return;
      end
      if (tb_rand_chance(40)) env.read(addr, data);
      else begin
        env.write(addr, data, strb);
        if (word == REG_UPDATE && strb[0] && data[0]) source = -1;
        if (word == REG_COMMIT && strb[0] && !env.apb.err && (data & 3) != 0) commits++;
      end
    endtask

    // -------------------------------------------------------------------------
    // Traffic actions
    // -------------------------------------------------------------------------
    task action_source();
      int new_source = sources_allowed[tb_rand_range(0, sources_allowed.size() - 1)];
      set_source(new_source, tb_rand_range(0, 1));
    endtask

    task action_ffe();
      int cursor;
      int taps[TAPS];
      random_ffe(cursor, taps, tb_rand_chance(15) != 0);
      load_ffe(cursor, taps);
      env.run(tb_rand_range(0, 6));
      commit(COMMIT_FFE | (tb_rand_chance(20) ? COMMIT_PD : 0));
    endtask

    task action_pd();
      int table_codes[PD_POINTS];
      random_pd(table_codes, tb_rand_chance(15) != 0);
      load_pd(table_codes);
      commit(COMMIT_PD);
    endtask

    // A second commit and a shadow write of a bank while its commit is
    // pending are refused, and so is a two-bank commit while either pends
    task action_pending();
      int          bank  = tb_rand_range(0, 2);
      int unsigned first = bank == 0 ? COMMIT_FFE : bank == 1 ? COMMIT_PD : COMMIT_FFE | COMMIT_PD;
      int unsigned second;
      int          shadow;

      wait_commits();
      env.write_check(REG_COMMIT, first, 0, "first commit");
      commits++;
      env.run(tb_rand_range(0, 2));
      case (tb_rand_range(0, 3))
        0: begin
          second = first & COMMIT_FFE ? COMMIT_FFE : COMMIT_PD;
          env.write_check(REG_COMMIT, second, 1, "second commit while pending");
          commits_refused++;
        end
        1: begin
          env.write_check(REG_COMMIT, COMMIT_FFE | COMMIT_PD, 1, "two-bank commit while one pends");
          commits_refused++;
        end
        default: begin
          if (first & COMMIT_FFE)
            shadow = tb_rand_chance(30) ? REG_FFE_SHADOW_CURSOR
                                        : REG_FFE_SHADOW_COEF + 4 * tb_rand_range(0, TAPS - 1);
          else shadow = REG_PD_SHADOW + 4 * tb_rand_range(0, PD_POINTS - 1);
          env.write_check(shadow, tb_rand_u32(), 1, "shadow write while pending");
          shadow_refused++;
        end
      endcase
    endtask

    task action_valid();
      int choices[5] = '{0, 50, 80, 95, 100};
      env.stream.valid_percent = choices[tb_rand_range(0, 4)];
    endtask

    task action_enable();
      enable(0);
      env.run(tb_rand_range(0, 20));
      enable(1);
    endtask

    task action_clear();
      if (tb_rand_chance(50)) env.write(REG_UNDERFLOW_CTRL, 1, 4'(tb_rand_u32()) | 4'h1);
      else env.write(REG_IRQ_STATUS, tb_rand_range(0, 7));
      if (tb_rand_chance(30)) env.write(REG_IRQ_ENABLE, tb_rand_range(0, 7));
    endtask

    // APB access in the first cycle after a reset: either its set-up phase
    // or its access phase falls there. The call takes the last reset cycle.
    task access_after_reset(bit setup_in_reset);
      int addr = random_address();
      if (!setup_in_reset) env.step();
      if (tb_rand_chance(50)) env.apb.start(0, addr, 0, 0);
      else env.apb.start(1, addr, tb_rand_u32(), 4'(tb_rand_u32()));
      if (setup_in_reset) env.step();
      env.rst_n   = 1;
      env.presetn = 1;
      env.wait_apb();
    endtask

    // rst_n alone, held 4 to 10 cycles. A commit may be written in the
    // cycle before it falls.
    task action_rst_n();
      bit commit_before = tb_rand_chance(40);
      int length        = tb_rand_range(4, 10);

      env.wait_apb();
      if (commit_before) begin
        int cursor;
        int taps[TAPS];
        random_ffe(cursor, taps);
        wait_commits();
        load_ffe(cursor, taps);
        env.apb.start(1, REG_COMMIT, tb_rand_range(1, 3), 4'hf);
        env.step();
        env.step();
        if (!env.apb.done) tb_log::error("commit before rst_n did not complete in its access phase");
        else if (env.apb.err) commits_refused++;
        else begin
          commits++;
          commits_before_reset++;
        end
      end
      env.rst_n = 0;
      rst_n_pulses++;
      env.run(length - 1);
      if (tb_rand_chance(30)) begin
        env.write_check(REG_COMMIT, tb_rand_range(1, 3), 1, "commit while rst_n is low");
        commits_refused++;
      end
      access_after_reset(tb_rand_chance(50) != 0);
    endtask

    // presetn alone resets the registers, so the lane stops and the test
    // sets it up again
    task action_presetn();
      int length = tb_rand_range(4, 10);

      env.wait_apb();
      env.presetn = 0;
      presetn_pulses++;
      env.run(length - 1);
      access_after_reset(tb_rand_chance(50) != 0);
      env.run(tb_rand_range(0, 4));
      source  = 0;
      precode = 0;
      set_source(sources_allowed[tb_rand_range(0, sources_allowed.size() - 1)], tb_rand_range(0, 1));
      enable(1);
    endtask

    task traffic(int actions);
      int total = weight_idle + weight_access + weight_source + weight_apply + weight_ffe +
                  weight_pd + weight_pending + weight_valid + weight_enable + weight_rst_n +
                  weight_presetn + weight_clear;
      for (int action = 0; action < actions; action++) begin
        int pick = tb_rand_range(0, total - 1);
        if ((pick -= weight_idle) < 0) env.run(tb_rand_range(1, 24));
        else if ((pick -= weight_access) < 0) random_access(quiet_access);
        else if ((pick -= weight_source) < 0) action_source();
        else if ((pick -= weight_apply) < 0) env.write(REG_UPDATE, UPDATE_APPLY);
        else if ((pick -= weight_ffe) < 0) action_ffe();
        else if ((pick -= weight_pd) < 0) action_pd();
        else if ((pick -= weight_pending) < 0) action_pending();
        else if ((pick -= weight_valid) < 0) action_valid();
        else if ((pick -= weight_enable) < 0) action_enable();
        else if ((pick -= weight_rst_n) < 0) action_rst_n();
        else if ((pick -= weight_presetn) < 0) action_presetn();
        else action_clear();
      end
    endtask

    function void weights(int idle, int access, int source_change, int apply, int ffe, int pd,
                          int pending, int valid, int enable_toggle, int rst_pulse,
                          int preset_pulse, int clear);
      weight_idle    = idle;
      weight_access  = access;
      weight_source  = source_change;
      weight_apply   = apply;
      weight_ffe     = ffe;
      weight_pd      = pd;
      weight_pending = pending;
      weight_valid   = valid;
      weight_enable  = enable_toggle;
      weight_rst_n   = rst_pulse;
      weight_presetn = preset_pulse;
      weight_clear   = clear;
    endfunction

    // -------------------------------------------------------------------------
    // Random traffic per source
    // -------------------------------------------------------------------------
    task t_stream();
      sources_allowed = '{SOURCE_STREAM};
      start(SOURCE_STREAM, 0);
      env.stream.valid_percent = 90;
      weights(30, 20, 8, 4, 6, 6, 2, 8, 0, 0, 0, 4);
      traffic(400);
    endtask

    task t_prbs();
      sources_allowed = '{SOURCE_PRBS, SOURCE_PRBS, SOURCE_PATTERN};
      start(SOURCE_PRBS, tb_rand_range(0, 1));
      env.stream.valid_percent = 60;
      weights(30, 10, 8, 4, 6, 6, 2, 4, 3, 0, 0, 2);
      for (int round = 0; round < 8; round++) begin
        env.write(REG_PRBS_SEED, tb_rand_u32() | 1);
        set_source(SOURCE_PATTERN, precode);
        env.run(tb_rand_range(1, 4));
        set_source(SOURCE_PRBS, tb_rand_range(0, 1));
        traffic(40);
      end
    endtask

    task t_pattern();
      sources_allowed = '{SOURCE_PATTERN};
      start(SOURCE_PATTERN, 0);
      env.stream.valid_percent = 70;
      weights(30, 10, 8, 4, 6, 6, 2, 4, 0, 0, 0, 2);
      for (int round = 0; round < 12; round++) begin
        env.write(REG_PATTERN_LO, tb_rand_u32(), 4'(tb_rand_u32()));
        env.run(tb_rand_range(0, 3));
        env.write(REG_PATTERN_HI, tb_rand_u32());
        traffic(25);
      end
    endtask

    // Every cursor position with random taps, committed in mid-traffic, then
    // a saturating set at the same cursor
    task t_cursor();
      int taps[TAPS];
      int drawn_cursor;
      sources_allowed = '{SOURCE_STREAM, SOURCE_PRBS};
      start(SOURCE_PRBS, 0);
      env.stream.valid_percent = 90;
      for (int cursor = 0; cursor < TAPS; cursor++) begin
        for (int pass = 0; pass < 2; pass++) begin
          random_ffe(drawn_cursor, taps, pass == 1, cursor);
          load_ffe(cursor, taps);
          env.run(tb_rand_range(0, 5));
          commit(COMMIT_FFE);
          env.run(tb_rand_range(8, 30));
          check_read(REG_FFE_ACTIVE_CURSOR, "active cursor", 0, cursor, 'h7);
          for (int tap = 0; tap < TAPS; tap++) env.read_check(REG_FFE_ACTIVE_COEF + 4 * tap,
                                                               taps[tap], "active tap");
          if (tb_rand_chance(50)) set_source(tb_rand_range(0, 1), tb_rand_range(0, 1));
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // Commits
    // -------------------------------------------------------------------------
    task t_commit();
      int          cursor;
      int          taps[TAPS];
      int          table_codes[PD_POINTS];
      int unsigned status;

      sources_allowed = '{SOURCE_STREAM, SOURCE_PRBS, SOURCE_PATTERN};
      start(SOURCE_PRBS, 1);
      env.stream.valid_percent = 80;
      env.write(REG_IRQ_ENABLE, 7);

      // FFE bank pending: its shadow and a second commit refused, the other
      // bank's shadow still open
      random_ffe(cursor, taps);
      load_ffe(cursor, taps);
      env.write_check(REG_COMMIT, COMMIT_FFE, 0, "FFE commit");
      commits++;
      check_read(REG_COMMIT_STATUS, "FFE pending", 0, 1, 3);
      env.write_check(REG_COMMIT, COMMIT_FFE, 1, "second FFE commit while pending");
      env.write_check(REG_FFE_SHADOW_COEF + 4 * tb_rand_range(0, TAPS - 1), 5, 1,
                      "FFE shadow write while pending");
      env.write_check(REG_PD_SHADOW + 4 * tb_rand_range(0, PD_POINTS - 1), 0, 0,
                      "table shadow write while the FFE commit pends");
      commits_refused++;
      shadow_refused++;
      wait_commits();
      check_read(REG_IRQ_STATUS, "FFE_DONE", 0, IRQ_FFE_DONE, IRQ_FFE_DONE);
      env.write(REG_IRQ_STATUS, 7);

      // Table bank pending
      random_pd(table_codes);
      load_pd(table_codes);
      env.write_check(REG_COMMIT, COMMIT_PD, 0, "table commit");
      commits++;
      env.write_check(REG_PD_SHADOW + 4 * tb_rand_range(0, PD_POINTS - 1), 3, 1,
                      "table shadow write while pending");
      env.write_check(REG_FFE_SHADOW_CURSOR, 2, 0, "FFE shadow write while the table commit pends");
      env.write_check(REG_COMMIT, COMMIT_PD, 1, "second table commit while pending");
      env.write_check(REG_COMMIT, COMMIT_FFE | COMMIT_PD, 1, "two-bank commit while the table pends");
      commits_refused += 2;
      shadow_refused++;
      check_read(REG_COMMIT_STATUS, "refused two-bank commit left the FFE bank idle", 0, 2, 3);
      wait_commits();
      for (int point = 0; point < PD_POINTS; point++)
        env.read_check(REG_PD_ACTIVE + 4 * point, table_codes[point], "active breakpoint");

      // Both banks in one write, then the FFE bank again once its copy is
      // made while the table still pends
      random_ffe(cursor, taps);
      load_ffe(cursor, taps);
      random_pd(table_codes);
      load_pd(table_codes);
      env.write_check(REG_COMMIT, COMMIT_FFE | COMMIT_PD, 0, "two-bank commit");
      commits++;
      env.run(5);
      env.write_check(REG_COMMIT, COMMIT_FFE, 0, "FFE commit once its copy is made");
      commits++;
      env.write_check(REG_COMMIT, COMMIT_FFE, 1, "FFE commit while its second commit pends");
      commits_refused++;
      wait_commits();

      // Strobe 0 commits nothing, and a stopped lane commits on time
      env.write(REG_COMMIT, COMMIT_FFE | COMMIT_PD, 4'b0000);
      check_read(REG_COMMIT_STATUS, "commit without strobe", 0, 0, 3);
      enable(0);
      random_ffe(cursor, taps);
      load_ffe(cursor, taps);
      commit(COMMIT_FFE | COMMIT_PD);
      env.run(12);
      env.read(REG_COMMIT_STATUS, status);
      tb_log::check((status & 3) == 0, "commit of a stopped lane still pending after 14 cycles");
      enable(1);

      // Random commits in mid-traffic
      weights(20, 5, 6, 2, 12, 12, 12, 4, 2, 0, 0, 2);
      traffic(200);
    endtask

    // Writes to a pending bank with every strobe pattern, and commit writes
    // whose command byte has no strobe. The model's PSLVERR is the reference.
    task t_pending_strobes();
      sources_allowed = '{SOURCE_PRBS};
      start(SOURCE_PRBS, 0);
      for (int round = 0; round < 32; round++) begin
        int       bank   = round % 2;
        bit [3:0] strb   = 4'((round / 2) % 16);
        int       shadow = bank == 0 ? (round % 4 == 0 ? REG_FFE_SHADOW_CURSOR
                                                      : REG_FFE_SHADOW_COEF + 4 * tb_rand_range(0, TAPS - 1))
                                     : REG_PD_SHADOW + 4 * tb_rand_range(0, PD_POINTS - 1);
        wait_commits();
        commit(bank == 0 ? COMMIT_FFE : COMMIT_PD);
        env.write(shadow | tb_rand_range(0, 3), tb_rand_u32(), strb);
        if (env.apb.err) shadow_refused++;
        env.write(REG_COMMIT, bank == 0 ? COMMIT_FFE : COMMIT_PD, strb & 4'b1110);
        env.run(tb_rand_range(0, 4));
      end
    endtask

    // -------------------------------------------------------------------------
    // Commit timing without the model
    // -------------------------------------------------------------------------
    // The pattern source repeats one vector, so the DAC shows one vector per
    // bank state. The reset set and the identity give 16 l, and the half set
    // (main tap 64) and the half table (-64 + 8i) each halve it.
    task read_at(int addr, longint access, output int unsigned data);
      while (env.cycle < access - 1) env.step();
      if (env.cycle != access - 1) tb_log::error($sformatf("read of 0x%03h planned for a past cycle", addr));
      env.apb.start(0, addr, 0, 0);
      env.wait_apb();
      data = env.apb.rdata;
    endtask

    function bit [DAC_BITS-1:0] pattern_codes(bit [63:0] pattern_bits, int scale);
      int previous = 0;
      bit [TDATA_W-1:0] bits;
      for (int bit_index = 0; bit_index < TDATA_W; bit_index++)
        bits[bit_index] = pattern_bits[bit_index % 64];
      pattern_codes = encode(bits, 0, previous);
      for (int position = 0; position < LANES; position++)
        pattern_codes[8*position+:8] = 8'(int'($signed(pattern_codes[8*position+:8])) * scale / 16);
    endfunction

    task expect_vector(longint cycle, bit [DAC_BITS-1:0] codes, string what);
      while (env.cycle <= cycle) env.step();
      if (!env.dac_history.exists(cycle) || env.dac_history[cycle] !== codes)
        tb_log::error($sformatf("%s: DAC vector of cycle %0d differs from the datasheet's", what, cycle));
    endtask

    task t_commit_timing();
      bit [63:0]   pattern_bits = 64'hE4E4_E4E4_E4E4_E4E4;
      int          half_tap[TAPS] = '{64, 0, 0, 0, 0, 0, 0, 0};
      int          reset_tap[TAPS] = '{128, 0, 0, 0, 0, 0, 0, 0};
      int          half_table[PD_POINTS];
      int          identity[PD_POINTS];
      int unsigned data;
      longint      t;

      for (int point = 0; point < PD_POINTS; point++) half_table[point] = -64 + 8 * point;
      identity_pd(identity);
      start(SOURCE_PATTERN, 0);
      env.record = 1;
      env.run(LATENCY + 4);
      expect_vector(env.cycle - 1, pattern_codes(pattern_bits, 16), "reset set and identity");

      for (int round = 0; round < 4; round++) begin
        bit ffe_bank   = round % 2 == 0;
        int lag        = ffe_bank ? 6 : 10;
        bit to_half    = round < 2;
        int scales[5]  = '{16, 8, 4, 8, 16};

        // Commit in cycle t, then read the bank just before and at its copy
        if (ffe_bank && to_half) load_ffe(0, half_tap);
        else if (ffe_bank) load_ffe(0, reset_tap);
        else if (to_half) load_pd(half_table);
        else load_pd(identity);
        env.write(REG_IRQ_STATUS, 7);
        env.write(REG_COMMIT, ffe_bank ? COMMIT_FFE : COMMIT_PD);
        t = env.apb.access_cycle;
        read_at(REG_COMMIT_STATUS, t + lag, data);
        tb_log::check((data & 3) == (ffe_bank ? 1 : 2), $sformatf("round %0d: not pending in t + %0d", round, lag));
        read_at(ffe_bank ? REG_FFE_ACTIVE_COEF : REG_PD_ACTIVE, t + lag + 2, data);
        tb_log::check(data == (ffe_bank ? (to_half ? 64 : 128) : (to_half ? -64 : -128)),
                      $sformatf("round %0d: active bank 0x%08h in t + %0d", round, data, lag + 2));
        read_at(REG_IRQ_STATUS, t + lag + 4, data);
        tb_log::check(data == (ffe_bank ? IRQ_FFE_DONE : IRQ_PD_DONE),
                      $sformatf("round %0d: IRQ_STATUS 0x%08h in t + %0d", round, data, lag + 4));

        // The first slot with the new bank is t + 1, on the DAC in t + 15
        expect_vector(t + LATENCY, pattern_codes(pattern_bits, scales[round]), "last vector before the commit");
        expect_vector(t + LATENCY + 1, pattern_codes(pattern_bits, scales[round+1]), "first vector after the commit");
        env.run(4);
      end

      // A commit pending when rst_n falls in t + 3 is copied at the end of
      // that cycle, and its bit is set then
      for (int round = 0; round < 2; round++) begin
        bit ffe_bank = round == 0;
        if (ffe_bank) load_ffe(0, half_tap);
        else load_pd(half_table);
        env.write(REG_IRQ_STATUS, 7);
        env.write(REG_COMMIT, ffe_bank ? COMMIT_FFE : COMMIT_PD);
        t = env.apb.access_cycle;
        while (env.cycle < t + 2) env.step();
        env.apb.start(0, REG_COMMIT_STATUS, 0, 0);
        env.step();
        env.rst_n = 0;
        rst_n_pulses++;
        env.wait_apb();
        tb_log::check((env.apb.rdata & 3) == (ffe_bank ? 1 : 2),
                      $sformatf("reset round %0d: not pending in the first reset cycle", round));
        read_at(REG_IRQ_STATUS, t + 5, data);
        tb_log::check(data == (ffe_bank ? IRQ_FFE_DONE : IRQ_PD_DONE),
                      $sformatf("reset round %0d: IRQ_STATUS 0x%08h after the first reset cycle", round, data));
        read_at(ffe_bank ? REG_FFE_ACTIVE_COEF : REG_PD_ACTIVE, t + 7, data);
        tb_log::check(data == (ffe_bank ? 64 : -64), $sformatf("reset round %0d: active bank 0x%08h", round, data));
        env.rst_n = 1;
        env.run(LATENCY + 4);
        expect_vector(env.cycle - 1, pattern_codes(pattern_bits, ffe_bank ? 8 : 4), "vector after the reset");
        if (ffe_bank) continue;
        load_ffe(0, reset_tap);
        load_pd(identity);
        commit(COMMIT_FFE | COMMIT_PD);
        env.run(LATENCY + 12);
      end
    endtask

    // A pattern write, an UPDATE.APPLY of precoding and of the stream source
    // in cycle t each reach slot t + 1, on the DAC in t + 15
    function bit [DAC_BITS-1:0] bits_codes(bit [TDATA_W-1:0] bits, bit precoding, int previous);
      return encode(bits, precoding, previous);
    endfunction

    function bit [TDATA_W-1:0] pattern_vector(bit [63:0] pattern_bits);
      for (int bit_index = 0; bit_index < TDATA_W; bit_index++)
        pattern_vector[bit_index] = pattern_bits[bit_index % 64];
    endfunction

    task t_apply_timing();
      bit [63:0]        old_bits;
      bit [63:0]        new_bits;
      bit [TDATA_W-1:0] bits;
      int               gray[4] = '{0, 1, 3, 2};
      int               last;
      int unsigned      data;
      longint           t;

      start(SOURCE_PATTERN, 0);
      env.record = 1;
      for (int round = 0; round < 6; round++) begin
        old_bits = {tb_rand_u32(), tb_rand_u32()};
        new_bits = {tb_rand_u32(), tb_rand_u32()};
        env.write(REG_PATTERN_HI, old_bits[63:32]);
        env.write(REG_PATTERN_LO, old_bits[31:0]);
        env.run(LATENCY + 4);

        // Pattern word
        env.write(REG_PATTERN_LO, new_bits[31:0]);
        t = env.apb.access_cycle;
        expect_vector(t + LATENCY, bits_codes(pattern_vector(old_bits), 0, 0), "pattern before its write");
        expect_vector(t + LATENCY + 1,
                      bits_codes(pattern_vector({old_bits[63:32], new_bits[31:0]}), 0, 0),
                      "pattern after its write");
        env.write(REG_PATTERN_LO, old_bits[31:0]);
        env.run(LATENCY + 4);

        // Precoding on, whose carry is the last symbol sent without it
        env.write(REG_ENC_CTRL, SOURCE_PATTERN | ENC_PRECODE);
        env.write(REG_UPDATE, UPDATE_APPLY);
        t = env.apb.access_cycle;
        read_at(REG_STATUS, t + 2, data);
        tb_log::check(data[8] && data[5:4] == 2, $sformatf("STATUS 0x%08h after APPLY", data));
        bits = pattern_vector(old_bits);
        last = gray[bits[TDATA_W-2+:2]];
        expect_vector(t + LATENCY, bits_codes(bits, 0, 0), "last vector without precoding");
        expect_vector(t + LATENCY + 1, bits_codes(bits, 1, last), "first precoded vector");

        // Back to the stream, off precoding, with tvalid high
        env.write(REG_ENC_CTRL, SOURCE_STREAM);
        env.write(REG_UPDATE, UPDATE_APPLY);
        t = env.apb.access_cycle;
        env.run(LATENCY + 2);
        expect_vector(t + LATENCY + 1, bits_codes(env.beat_history[t + 1], 0, 0),
                      "first stream vector");

        // PRBS31 after another source starts from the seed
        env.write(REG_PRBS_SEED, (tb_rand_u32() & 'h7FFF_FFFF) | 2);
        prbs_load(env.apb.wdata);
        env.write(REG_ENC_CTRL, SOURCE_PRBS);
        env.write(REG_UPDATE, UPDATE_APPLY);
        t = env.apb.access_cycle;
        for (int bit_index = 0; bit_index < TDATA_W; bit_index++) bits[bit_index] = prbs_next();
        expect_vector(t + LATENCY + 1, bits_codes(bits, 0, 0), "first PRBS vector after a switch");
        set_source(SOURCE_PATTERN, 0);
        env.run(LATENCY + 4);
      end
    endtask

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------
    function int unsigned reset_value(int word);
      if (word == REG_ID) return ID_VALUE;
      if (word == REG_INFO) return LANES | (LATENCY << 16);
      if (word == REG_PRBS_SEED) return 'h7FFF_FFFF;
      if (word == REG_PATTERN_LO || word == REG_PATTERN_HI) return 'hE4E4_E4E4;
      if (word == REG_FFE_SHADOW_COEF || word == REG_FFE_ACTIVE_COEF) return 128;
      if (word >= REG_PD_SHADOW && word < REG_PD_SHADOW + 4 * PD_POINTS)
        return -128 + 16 * ((word - REG_PD_SHADOW) / 4);
      if (word >= REG_PD_ACTIVE && word < REG_PD_ACTIVE + 4 * PD_POINTS)
        return -128 + 16 * ((word - REG_PD_ACTIVE) / 4);
      return 0;
    endfunction

    task check_read(int addr, string what, bit nonzero, int unsigned expected = 0,
                    int unsigned mask = 'hFFFF_FFFF);
      int unsigned data;
      env.read(addr, data);
      if (nonzero) tb_log::check((data & mask) != 0, $sformatf("%s: read 0x%03h gave 0", what, addr));
      else tb_log::check((data & mask) == (expected & mask),
                         $sformatf("%s: read 0x%03h gave 0x%08h, expected 0x%08h", what, addr,
                                   data & mask, expected & mask));
    endtask

    task t_regs();
      int words[$];
      int unsigned data;

      env.reset_both(4);
      env.run(2);
      for (int addr = 0; addr < 'h200; addr += 4) if (mapped(addr)) words.push_back(addr);

      // Reset values
      foreach (words[index]) env.read_check(words[index], reset_value(words[index]), "reset value");

      // Every register written with random data and strobes, then read
      for (int pass = 0; pass < 3; pass++) begin
        foreach (words[index]) begin
          int          word = words[index];
          bit [3:0]    strb = pass == 0 ? 4'hf : 4'(tb_rand_u32());
          int unsigned value = tb_rand_u32();
          if (word == REG_ENC_CTRL) value = tb_rand_range(0, 3) | (tb_rand_range(0, 1) << 4);
          if (word == REG_COMMIT) value = pass == 2 ? tb_rand_range(0, 3) : 0;
          env.write(word | tb_rand_range(0, 3), value, strb);
          if (read_only(word)) tb_log::check(env.apb.err, $sformatf("RO write to 0x%03h not refused", word));
          env.read(word, data);
          if (word == REG_COMMIT && value != 0) wait_commits();
        end
      end

      // Unmapped words, read and written
      for (int access = 0; access < 40; access++) begin
        int addr;
        do addr = tb_rand_range(0, 'hFFF) & 'hFFC; while (mapped(addr));
        if (access % 2 == 0) env.read_check(addr, 0, "unmapped read", 'hFFFF_FFFF, 1);
        else env.write_check(addr, tb_rand_u32(), 1, "unmapped write", 4'(tb_rand_u32()));
      end

      // Field widths, sign extension and byte strobes
      env.write(REG_IRQ_ENABLE, 'hFFFF_FFFF);
      env.read_check(REG_IRQ_ENABLE, 7, "IRQ_ENABLE width");
      env.write(REG_ENC_CTRL, 'hFFFF_FFF2);
      env.read_check(REG_ENC_CTRL, 'h12, "ENC_CTRL fields");
      env.write(REG_PRBS_SEED, 'hFFFF_FFFF);
      env.read_check(REG_PRBS_SEED, 'h7FFF_FFFF, "PRBS_SEED width");
      env.write(REG_FFE_SHADOW_CURSOR, 'hFFFF_FFFF);
      env.read_check(REG_FFE_SHADOW_CURSOR, 7, "shadow cursor width");
      env.write(REG_FFE_SHADOW_COEF + 4, 'h0000_0100);
      env.read_check(REG_FFE_SHADOW_COEF + 4, 'hFFFF_FF00, "tap -256 sign-extended");
      env.write(REG_FFE_SHADOW_COEF + 4, 'hFFFF_FFFF, 4'b0001);
      env.read_check(REG_FFE_SHADOW_COEF + 4, 'hFFFF_FFFF, "tap low byte written alone");
      env.write(REG_FFE_SHADOW_COEF + 4, 'h0000_0000, 4'b0010);
      env.read_check(REG_FFE_SHADOW_COEF + 4, 'h0000_00FF, "tap bit 8 written alone");
      env.write(REG_PD_SHADOW + 8, 'h0000_01FF);
      env.read_check(REG_PD_SHADOW + 8, 'hFFFF_FFFF, "breakpoint -1 sign-extended");
      env.write(REG_PATTERN_HI, 'h1234_5678);
      env.write(REG_PATTERN_HI, 'hABCD_EF01, 4'b1010);
      env.read_check(REG_PATTERN_HI, 'hAB34_EF78, "pattern bytes by strobe");

      // Refused field values
      env.write_check(REG_ENC_CTRL, 3, 1, "source 3");
      env.write_check(REG_ENC_CTRL, 'h13, 1, "source 3 with precoding");
      env.write_check(REG_PRBS_SEED, 0, 1, "seed 0");
      env.write_check(REG_PRBS_SEED, 'h8000_0000, 1, "seed 0 in the low 31 bits");
      env.write_check(REG_ENC_CTRL, 2, 0, "source 2");
      env.write_check(REG_PRBS_SEED, 1, 0, "seed 1");

      // RO writes whatever their strobes
      env.write_check(REG_ID, 0, 1, "ID write without strobe", 4'h0);
      env.write_check(REG_STATUS, 'hFFFF_FFFF, 1, "STATUS write");

      // Interrupts: an FFE commit sets FFE_DONE, irq follows the enable
      env.write(REG_IRQ_ENABLE, IRQ_FFE_DONE);
      commit(COMMIT_FFE);
      env.run(10);
      check_read(REG_IRQ_STATUS, "FFE_DONE after a commit", 0, IRQ_FFE_DONE, IRQ_FFE_DONE);
      tb_log::check(vif.irq === 1'b1, "irq low with FFE_DONE enabled");
      env.write(REG_IRQ_STATUS, IRQ_FFE_DONE, 4'h0);
      check_read(REG_IRQ_STATUS, "W1C without strobe", 0, IRQ_FFE_DONE, IRQ_FFE_DONE);
      env.write(REG_IRQ_STATUS, IRQ_FFE_DONE);
      check_read(REG_IRQ_STATUS, "W1C", 0, 0, IRQ_FFE_DONE);

      // Traffic with random accesses, including refused ones
      sources_allowed = '{SOURCE_STREAM, SOURCE_PRBS, SOURCE_PATTERN};
      start(SOURCE_PATTERN, 0);
      weights(10, 60, 4, 4, 4, 4, 4, 2, 2, 0, 0, 4);
      traffic(300);
    endtask

    // -------------------------------------------------------------------------
    // Stream start and underflows
    // -------------------------------------------------------------------------
    task t_underflow();
      sources_allowed = '{SOURCE_STREAM};
      for (int round = 0; round < 8; round++) begin
        // Leave the stream not started, with no beat waiting on the port
        env.stream.hold_low = 1;
        if (round > 0) env.run(2);
        case (round % 4)
          0: begin
            if (round == 0) start(SOURCE_STREAM, tb_rand_range(0, 1));
            else begin
              set_source(SOURCE_PRBS, tb_rand_range(0, 1));
              env.run(tb_rand_range(1, 8));
              set_source(SOURCE_STREAM, tb_rand_range(0, 1));
            end
          end
          1: begin
            enable(0);
            env.run(tb_rand_range(0, 8));
            enable(1);
          end
          2: begin
            env.rst_n = 0;
            rst_n_pulses++;
            env.run(tb_rand_range(4, 8));
            env.rst_n = 1;
          end
          default: begin
            set_source(SOURCE_PATTERN, tb_rand_range(0, 1));
            env.run(tb_rand_range(1, 8));
            set_source(SOURCE_STREAM, tb_rand_range(0, 1));
          end
        endcase
        env.write(REG_IRQ_ENABLE, IRQ_UNDERFLOW);
        env.write(REG_UNDERFLOW_CTRL, 1);
        env.write(REG_IRQ_STATUS, IRQ_UNDERFLOW);

        // tvalid low before the first beat is no underflow
        env.run(tb_rand_range(1, 30));
        check_read(REG_UNDERFLOWS, "no underflow before the first beat", 0, 0);
        check_read(REG_STATUS, "not started", 0, 0, 2);

        // Gaps after the first beat are
        env.stream.hold_low = 0;
        env.stream.valid_percent = 100;
        env.run(tb_rand_range(1, 3));
        env.stream.valid_percent = tb_rand_range(20, 80);
        env.run(tb_rand_range(20, 60));
        check_read(REG_UNDERFLOWS, "underflows after the first beat", 1);
        check_read(REG_IRQ_STATUS, "UNDERFLOW set", 0, IRQ_UNDERFLOW, IRQ_UNDERFLOW);

        // An APPLY that keeps the stream keeps the started state
        env.write(REG_UPDATE, UPDATE_APPLY);
        env.run(3);
        check_read(REG_STATUS, "started kept by an APPLY without a switch", 0, 2, 2);
        traffic_clear_only(20);
      end
    endtask

    // One slot v without a beat, then an APB access whose access phase falls
    // in cycle v + offset. rst_n low from v + 1 is optional.
    task gap_with_access(int offset, bit write, int addr, int unsigned data, bit reset_after,
                         output int unsigned read_data);
      longint gap = env.cycle + 1;
      env.step();
      env.stream.hold_low = 1;
      if (offset == 1) env.apb.start(write, addr, data, 4'hf);
      env.step();
      env.stream.hold_low = 0;
      if (reset_after) env.rst_n = 0;
      if (offset == 2) env.apb.start(write, addr, data, 4'hf);
      env.wait_apb();
      if (env.apb.access_cycle != gap + offset) tb_log::error("access not in the planned cycle");
      read_data = env.apb.rdata;
      if (reset_after) begin
        env.run(4);
        env.rst_n = 1;
      end
      env.run(LATENCY + 4);
    endtask

    task t_underflow_timing();
      int unsigned count;
      int unsigned data;

      start(SOURCE_STREAM, 0);
      env.write(REG_IRQ_ENABLE, IRQ_UNDERFLOW);
      env.run(LATENCY + 4);
      check_read(REG_UNDERFLOWS, "no underflow with tvalid high", 0, 0);

      // Visible from v + 2
      gap_with_access(1, 0, REG_UNDERFLOWS, 0, 0, data);
      tb_log::check(data == 0, $sformatf("UNDERFLOWS %0d in v + 1, 0 expected", data));
      check_read(REG_UNDERFLOWS, "underflow after v + 1", 0, 1);
      gap_with_access(2, 0, REG_UNDERFLOWS, 0, 0, data);
      tb_log::check(data == 2, $sformatf("UNDERFLOWS %0d in v + 2, 2 expected", data));

      // Counted when rst_n falls in v + 1, and the bit is set
      env.write(REG_IRQ_STATUS, IRQ_UNDERFLOW);
      gap_with_access(2, 0, REG_UNDERFLOWS, 0, 1, data);
      tb_log::check(data == 3, $sformatf("UNDERFLOWS %0d in v + 2 with rst_n low from v + 1, 3 expected", data));
      check_read(REG_IRQ_STATUS, "UNDERFLOW bit with rst_n low from v + 1", 0, IRQ_UNDERFLOW, IRQ_UNDERFLOW);

      // A clear with the count in the same cycle leaves 1
      gap_with_access(1, 1, REG_UNDERFLOW_CTRL, 1, 0, data);
      check_read(REG_UNDERFLOWS, "clear in the cycle of the count", 0, 1);
      gap_with_access(1, 1, REG_IRQ_STATUS, IRQ_UNDERFLOW, 0, data);
      check_read(REG_IRQ_STATUS, "W1C in the cycle of the event", 0, IRQ_UNDERFLOW, IRQ_UNDERFLOW);
      check_read(REG_UNDERFLOWS, "count after the W1C", 0, 2);

      // presetn low in v + 1 resets the counter instead
      env.step();
      env.stream.hold_low = 1;
      env.step();
      env.stream.hold_low = 0;
      env.presetn = 0;
      presetn_pulses++;
      env.run(4);
      env.presetn = 1;
      env.run(2);
      check_read(REG_UNDERFLOWS, "count after presetn in v + 1", 0, 0);
      check_read(REG_IRQ_STATUS, "status after presetn in v + 1", 0, 0);
    endtask

    // The accesses leave source, enable and banks alone
    task traffic_clear_only(int actions);
      weights(10, 4, 0, 0, 0, 0, 0, 2, 0, 0, 0, 4);
      quiet_access = 1;
      traffic(actions);
      quiet_access = 0;
    endtask

    // -------------------------------------------------------------------------
    // Sources, enable and resets
    // -------------------------------------------------------------------------
    task t_source();
      sources_allowed = '{SOURCE_STREAM, SOURCE_PRBS, SOURCE_PATTERN};
      start(SOURCE_STREAM, 0);
      env.stream.valid_percent = 80;
      weights(10, 6, 30, 6, 4, 4, 2, 6, 0, 0, 0, 2);
      traffic(500);
    endtask

    task t_enable();
      sources_allowed = '{SOURCE_STREAM, SOURCE_PRBS, SOURCE_PATTERN};
      start(SOURCE_STREAM, 1);
      env.stream.valid_percent = 85;
      weights(16, 6, 8, 2, 4, 4, 2, 4, 24, 0, 0, 2);
      traffic(400);
    endtask

    task t_reset_lane();
      sources_allowed = '{SOURCE_STREAM, SOURCE_PRBS, SOURCE_PATTERN};
      start(SOURCE_STREAM, 1);
      env.stream.valid_percent = 90;
      weights(16, 6, 6, 2, 4, 4, 2, 4, 2, 24, 0, 2);
      traffic(400);
      tb_log::check(rst_n_pulses > 10, "fewer than 10 rst_n pulses");
      tb_log::check(commits_before_reset > 5, "fewer than 5 commits in the cycle before rst_n fell");
    endtask

    task t_reset_regs();
      sources_allowed = '{SOURCE_STREAM, SOURCE_PRBS, SOURCE_PATTERN};
      start(SOURCE_PRBS, 1);
      env.stream.valid_percent = 90;
      weights(16, 6, 6, 2, 4, 4, 2, 4, 2, 0, 24, 2);
      traffic(400);
      tb_log::check(presetn_pulses > 10, "fewer than 10 presetn pulses");
    endtask

    task t_mixed();
      sources_allowed = '{SOURCE_STREAM, SOURCE_PRBS, SOURCE_PATTERN};
      start(SOURCE_STREAM, 0);
      env.stream.valid_percent = 90;
      weights(20, 12, 8, 3, 6, 6, 4, 6, 4, 4, 3, 3);
      traffic(1500);
    endtask

    // -------------------------------------------------------------------------
    // Source codes without the model
    // -------------------------------------------------------------------------
    // With the reset FFE set and the identity table, level index p leaves as
    // code 16 (2p - 3). Each source is worked out here from the datasheet and
    // checked vector by vector over one running period.
    bit prbs_history[31];

    function void prbs_load(int unsigned prbs_seed);
      for (int bit_index = 0; bit_index < 31; bit_index++)
        prbs_history[bit_index] = prbs_seed[bit_index];
    endfunction

    function bit prbs_next();
      bit next = prbs_history[0] ^ prbs_history[3];
      for (int bit_index = 0; bit_index < 30; bit_index++)
        prbs_history[bit_index] = prbs_history[bit_index+1];
      prbs_history[30] = next;
      return next;
    endfunction

    function bit [DAC_BITS-1:0] encode(bit [TDATA_W-1:0] bits, bit precoding,
                                       inout int previous);
      bit [DAC_BITS-1:0] codes;
      for (int position = 0; position < LANES; position++)
        codes[8*position+:8] = 8'(16 * (2 * symbol_of(bits, position, precoding, previous) - 3));
      return codes;
    endfunction

    function int symbol_of(bit [TDATA_W-1:0] bits, int position, bit precoding,
                           inout int previous);
      int gray[4] = '{0, 1, 3, 2};
      int symbol  = gray[bits[2*position+:2]];
      if (precoding) symbol = (symbol - previous + 4) % 4;
      previous = symbol;
      return symbol;
    endfunction

    task t_source_codes();
      bit [63:0] pattern_bits;

      start(SOURCE_STREAM, 0);
      for (int round = 0; round < 9; round++) begin
        int                   round_source = round % 3;
        int                   round_precode = (round / 3) % 2;
        int unsigned          prbs_seed = tb_rand_u32() & 'h7FFF_FFFF;
        int                   previous = 0;
        bit [TDATA_W-1:0]     bits;
        bit [DAC_BITS-1:0]    expected;
        int                   wrong = 0;

        if (round == 8) prbs_seed = 'h7FFF_FFFF;
        if (prbs_seed == 0) prbs_seed = 1;
        pattern_bits = {tb_rand_u32(), tb_rand_u32()};
        enable(0);
        env.stream.valid_percent = 100;
        env.write(REG_PRBS_SEED, prbs_seed);
        env.write(REG_PATTERN_LO, pattern_bits[31:0]);
        env.write(REG_PATTERN_HI, pattern_bits[63:32]);
        set_source(round == 8 ? SOURCE_PRBS : round_source, round_precode);
        env.run(2);
        env.live_vectors.delete();
        env.beats_taken.delete();
        env.collect = 1;
        enable(1);
        env.run(tb_rand_range(50, 90));
        enable(0);
        env.run(LATENCY + 2);
        env.collect = 0;

        prbs_load(prbs_seed);
        if (env.live_vectors.size() < 30)
          tb_log::error($sformatf("source %0d: %0d live vectors, at least 30 expected", source,
                                  env.live_vectors.size()));
        foreach (env.live_vectors[index]) begin
          case (source)
            SOURCE_STREAM:  bits = index < env.beats_taken.size() ? env.beats_taken[index] : '0;
            SOURCE_PRBS:    for (int bit_index = 0; bit_index < TDATA_W; bit_index++)
                              bits[bit_index] = prbs_next();
            default:        for (int bit_index = 0; bit_index < TDATA_W; bit_index++)
                              bits[bit_index] = pattern_bits[bit_index % 64];
          endcase
          expected = encode(bits, precode != 0, previous);
          if (env.live_vectors[index] !== expected && wrong++ < 3)
            tb_log::error($sformatf("source %0d, precoding %0d, seed 0x%08h: vector %0d of the period differs from the datasheet's codes",
                                    source, precode, prbs_seed, index));
        end
        tb_log::info($sformatf("source %0d, precoding %0d: %0d vectors checked, %0d differ",
                               source, precode, env.live_vectors.size(), wrong));
      end
    endtask

    // -------------------------------------------------------------------------
    // FFE and predistortion without the model
    // -------------------------------------------------------------------------
    // Random sets and tables, committed while the lane is stopped, then one
    // running period worked out here. Symbols before the period count as
    // level 0. The last vector is left out, because its window reaches into
    // a slot that the stop discarded.
    function int predistort(int table_codes[PD_POINTS], int y);
      int segment  = (y + 512) >>> 6;
      int fraction = (y + 512) & 63;
      int code     = table_codes[segment] +
                     (((table_codes[segment+1] - table_codes[segment]) * fraction + 32) >>> 6);
      return code > 127 ? 127 : code < -128 ? -128 : code;
    endfunction

    task t_ffe_codes();
      start(SOURCE_PRBS, 0);
      for (int round = 0; round < 12; round++) begin
        int                cursor;
        int                taps[TAPS];
        int                table_codes[PD_POINTS];
        int                levels[$];
        int                previous = 0;
        int                wrong = 0;
        int unsigned       prbs_seed = (tb_rand_u32() & 'h7FFF_FFFF) | 1;
        bit [63:0]         pattern_bits = {tb_rand_u32(), tb_rand_u32()};
        bit [TDATA_W-1:0]  bits;
        int                round_source = round % 3;

        random_ffe(cursor, taps, round % 4 == 3);
        if (round % 2 == 1) random_pd(table_codes, round % 4 == 1);
        else identity_pd(table_codes);
        enable(0);
        env.stream.valid_percent = 100;
        load_ffe(cursor, taps);
        load_pd(table_codes);
        commit(COMMIT_FFE | COMMIT_PD);
        wait_commits();
        env.write(REG_PRBS_SEED, prbs_seed);
        env.write(REG_PATTERN_LO, pattern_bits[31:0]);
        env.write(REG_PATTERN_HI, pattern_bits[63:32]);
        set_source(round_source, tb_rand_range(0, 1));
        env.run(2);
        env.live_vectors.delete();
        env.beats_taken.delete();
        env.collect = 1;
        enable(1);
        env.run(tb_rand_range(50, 90));
        enable(0);
        env.run(LATENCY + 2);
        env.collect = 0;

        prbs_load(prbs_seed);
        foreach (env.live_vectors[index]) begin
          case (source)
            SOURCE_STREAM:  bits = index < env.beats_taken.size() ? env.beats_taken[index] : '0;
            SOURCE_PRBS:    for (int bit_index = 0; bit_index < TDATA_W; bit_index++)
                              bits[bit_index] = prbs_next();
            default:        for (int bit_index = 0; bit_index < TDATA_W; bit_index++)
                              bits[bit_index] = pattern_bits[bit_index % 64];
          endcase
          for (int position = 0; position < LANES; position++)
            levels.push_back(2 * symbol_of(bits, position, precode != 0, previous) - 3);
        end

        for (int index = 0; index + 1 < env.live_vectors.size(); index++) begin
          for (int position = 0; position < LANES; position++) begin
            int n   = index * LANES + position;
            int sum = 0;
            int y;
            int code;
            for (int tap = 0; tap < TAPS; tap++)
              if (n + cursor - tap >= 0) sum += taps[tap] * levels[n + cursor - tap];
            y    = (sum + 1) >>> 1;
            y    = y > 511 ? 511 : y < -512 ? -512 : y;
            code = predistort(table_codes, y);
            if (int'($signed(env.live_vectors[index][8*position+:8])) != code && wrong++ < 3)
              tb_log::error($sformatf("source %0d, cursor %0d: vector %0d position %0d code %0d, datasheet %0d (y %0d)",
                                      source, cursor, index, position,
                                      $signed(env.live_vectors[index][8*position+:8]), code, y));
          end
        end
        if (env.live_vectors.size() < 30)
          tb_log::error($sformatf("%0d live vectors, at least 30 expected", env.live_vectors.size()));
        tb_log::info($sformatf("source %0d, precoding %0d, cursor %0d: %0d vectors checked, %0d codes differ",
                               source, precode, cursor, env.live_vectors.size() - 1, wrong));
      end
    endtask

    // -------------------------------------------------------------------------
    // Throughput
    // -------------------------------------------------------------------------
    // The stream never drops tvalid, so every slot carries a vector and the
    // DAC must show a live vector equal to the model's in every cycle of the
    // window. A switch into data mode starts the stream in its own slot.
    task t_throughput();
      longint window = 3000;
      longint first;
      longint live = 0;
      longint gaps = 0;
      real    symbols_per_cycle;
      int     cursor;
      int     taps[TAPS];
      int     table_codes[PD_POINTS];

      void'($value$plusargs("WINDOW=%d", window));
      sources_allowed = '{SOURCE_STREAM, SOURCE_PRBS, SOURCE_PATTERN};
      start(SOURCE_STREAM, 0);
      env.run(LATENCY + 2);

      first = env.cycle;
      fork
        begin
          while (env.cycle < first + window) begin
            case (tb_rand_range(0, 7))
              0: begin
                random_ffe(cursor, taps);
                load_ffe(cursor, taps);
                commit(COMMIT_FFE);
              end
              1: begin
                random_pd(table_codes);
                load_pd(table_codes);
                commit(COMMIT_PD);
              end
              2, 3: action_source();
              4, 5: random_access(1);
              default: env.run(tb_rand_range(1, 20));
            endcase
          end
        end
        begin
          @(negedge vif.clk);
          while (env.cycle < first + window) begin
            // Sample after the scoreboard of the cycle has run
            #0.75;
            if (env.cycle - 1 >= first) begin
              if (env.live() && vif.dac_code === env.exp_dac[DAC_BITS-1:0]) live++;
              else begin
                gaps++;
                if (gaps <= 5) tb_log::error("gap: no live DAC vector equal to the model's");
              end
            end
            @(negedge vif.clk);
          end
        end
      join

      symbols_per_cycle = real'(live) * LANES / real'(window);
      tb_log::figure($sformatf("tx_throughput %.3f symbols/cycle over %0d cycles, %0d gaps, %0d commits, %0d source changes, target 224",
                               symbols_per_cycle, window, gaps, commits, source_changes));
      tb_log::check(LANES == 224, "throughput measured below the product width");
      tb_log::check(symbols_per_cycle >= 224.0, "throughput below 224 symbols per cycle");
      tb_log::check(commits > 0 && source_changes > 0, "window without a commit or a source change");
    endtask

    // -------------------------------------------------------------------------
    // Latency
    // -------------------------------------------------------------------------
    // With the reset FFE set and the identity table, a symbol of level l
    // leaves as code 16 l, so each beat's codes are known without the model.
    function bit [DAC_BITS-1:0] beat_codes(bit [TDATA_W-1:0] beat);
      bit [DAC_BITS-1:0] codes;
      int                levels[4] = '{-3, -1, 3, 1};
      for (int position = 0; position < LANES; position++)
        codes[8*position+:8] = 8'(16 * levels[beat[2*position+:2]]);
      return codes;
    endfunction

    task t_latency();
      longint latency_min = 1000;
      longint latency_max = -1;
      longint matched = 0;
      longint beats   = 0;

      start(SOURCE_STREAM, 0);
      env.stream.valid_percent = 70;
      env.record = 1;
      env.run(600);
      env.stream.hold_low = 1;
      env.run(40);

      foreach (env.beat_history[accepted]) begin
        bit [DAC_BITS-1:0] codes = beat_codes(env.beat_history[accepted]);
        longint found = -1;
        beats++;
        for (longint shown = accepted; shown <= accepted + 32 && found < 0; shown++)
          if (env.dac_history.exists(shown) && env.dac_history[shown] == codes) found = shown;
        if (found < 0) begin
          tb_log::error($sformatf("beat accepted in cycle %0d never reached dac_code", accepted));
          continue;
        end
        matched++;
        if (found - accepted < latency_min) latency_min = found - accepted;
        if (found - accepted > latency_max) latency_max = found - accepted;
      end

      tb_log::figure($sformatf("tx_latency max %0d cycles, min %0d cycles, %0d of %0d beats, target at most 16",
                               latency_max, latency_min, matched, beats));
      tb_log::check(LANES == 224, "latency measured below the product width");
      tb_log::check(beats > 100, "fewer than 100 beats measured");
      tb_log::check(latency_max >= 0 && latency_max <= 16, "latency above 16 cycles");
    endtask

    // -------------------------------------------------------------------------
    // DAC linearity
    // -------------------------------------------------------------------------
    // Each table runs PRBS31 twice: with a spreading FFE set for the
    // deviation from y/4, and with a single main tap for the four levels.
    // Both sets keep y/4 inside the static output of codes -128 and 127,
    // because no table can reach a target beyond it.
    real    deviation_square;
    real    deviation_peak;
    longint deviation_count;
    longint out_of_reach;
    // Keyed by y + 512, because Verilator orders int keys and sorts int
    // queues as unsigned values
    real    level_sum[int];
    longint level_count[int];

    task measure(chandle dac, longint cycles, bit levels);
      real reach_low  = dm_dac_dpi_static(dac, -128);
      real reach_high = dm_dac_dpi_static(dac, 127);
      for (longint cycle = 0; cycle < cycles; cycle++) begin
        env.step();
        if (!env.live()) begin
          tb_log::error("squelched vector in the DAC run");
          continue;
        end
        for (int position = 0; position < LANES; position++) begin
          int  code = int'($signed(vif.dac_code[8*position+:8]));
          int  y    = dm_tx_dpi_y(env.model, position);
          real out  = dm_dac_dpi_static(dac, code);
          real deviation = out - real'(y) / 4.0;
          if (real'(y) / 4.0 > reach_high || real'(y) / 4.0 < reach_low) out_of_reach++;
          deviation_square += deviation * deviation;
          if (deviation > deviation_peak) deviation_peak = deviation;
          if (-deviation > deviation_peak) deviation_peak = -deviation;
          deviation_count++;
          if (levels) begin
            level_sum[y + 512]   = (level_sum.exists(y + 512) ? level_sum[y + 512] : 0.0) + out;
            level_count[y + 512] = (level_count.exists(y + 512) ? level_count[y + 512] : 0) + 1;
          end
        end
      end
    endtask

    task dac_run(chandle dac, int table_codes[PD_POINTS], string name, longint cycles,
                 output real rms, output real peak, output real rlm);
      int  spread[TAPS] = '{-16, 200, -32, 16, 0, 0, 0, 0};
      int  main[TAPS]   = '{254, 0, 0, 0, 0, 0, 0, 0};
      int  ys[$];
      real means[4];
      real spacing;

      deviation_square = 0.0;
      deviation_peak   = 0.0;
      deviation_count  = 0;
      out_of_reach     = 0;
      level_sum.delete();
      level_count.delete();

      enable(0);
      load_pd(table_codes);
      load_ffe(1, spread);
      commit(COMMIT_FFE | COMMIT_PD);
      wait_commits();
      env.write(REG_PRBS_SEED, tb_rand_u32() | 1);
      set_source(SOURCE_PRBS, 0);
      enable(1);
      env.run(LATENCY + 2);
      measure(dac, cycles, 0);

      load_ffe(0, main);
      commit(COMMIT_FFE);
      env.run(LATENCY + 2);
      measure(dac, cycles, 1);

      rms  = deviation_count > 0 ? $sqrt(deviation_square / real'(deviation_count)) : 1.0e9;
      peak = deviation_peak;
      if (out_of_reach > 0)
        tb_log::error($sformatf("%s: %0d targets y/4 beyond the DAC's reach", name, out_of_reach));

      foreach (level_sum[key]) ys.push_back(key);
      if (ys.size() != 4) begin
        tb_log::error($sformatf("%s: %0d distinct y values in the level run, 4 expected", name,
                                ys.size()));
        rlm = 0.0;
        return;
      end
      foreach (ys[level]) means[level] = level_sum[ys[level]] / real'(level_count[ys[level]]);
      spacing = means[1] - means[0];
      for (int level = 2; level < 4; level++)
        if (means[level] - means[level-1] < spacing) spacing = means[level] - means[level-1];
      rlm = 3.0 * spacing / (means[3] - means[0]);
      tb_log::info($sformatf("%s: levels %.3f %.3f %.3f %.3f LSB for y %0d %0d %0d %0d", name,
                             means[0], means[1], means[2], means[3], ys[0] - 512, ys[1] - 512,
                             ys[2] - 512, ys[3] - 512));
    endtask

    task t_dac_linearity();
      real    compression, bow, random_lsb;
      int     dac_seed;
      longint cycles = 1000;
      chandle dac;
      int     fitted[PD_POINTS];
      int     identity[PD_POINTS];
      real    rms_fit, peak_fit, rlm_fit, rms_id, peak_id, rlm_id;

      if (!$value$plusargs("DAC_COMPRESSION=%f", compression) ||
          !$value$plusargs("DAC_BOW=%f", bow) ||
          !$value$plusargs("DAC_RANDOM=%f", random_lsb) ||
          !$value$plusargs("DAC_SEED=%d", dac_seed)) begin
        tb_log::error("DAC model figures missing (+DAC_COMPRESSION, +DAC_BOW, +DAC_RANDOM, +DAC_SEED)");
        return;
      end
      void'($value$plusargs("CYCLES=%d", cycles));
      dac = dm_dac_dpi_new(compression, bow, random_lsb, dac_seed);
      for (int point = 0; point < PD_POINTS; point++) fitted[point] = dm_dac_dpi_fit(dac, point);
      identity_pd(identity);
      tb_log::info($sformatf("fitted table %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
                             fitted[0], fitted[1], fitted[2], fitted[3], fitted[4], fitted[5],
                             fitted[6], fitted[7], fitted[8], fitted[9], fitted[10], fitted[11],
                             fitted[12], fitted[13], fitted[14], fitted[15], fitted[16]));

      start(SOURCE_PRBS, 0);
      dac_run(dac, identity, "identity", cycles, rms_id, peak_id, rlm_id);
      dac_run(dac, fitted, "fitted", cycles, rms_fit, peak_fit, rlm_fit);

      tb_log::figure($sformatf("tx_dac_rms fitted %.3f LSB, identity %.3f LSB, target at most 0.5", rms_fit, rms_id));
      tb_log::figure($sformatf("tx_dac_peak fitted %.3f LSB, identity %.3f LSB, target at most 1", peak_fit, peak_id));
      tb_log::figure($sformatf("tx_dac_rlm fitted %.4f, identity %.4f, target at least 0.98", rlm_fit, rlm_id));
      tb_log::check(LANES == 224, "DAC figures measured below the product width");
      tb_log::check(rms_fit <= 0.5, "RMS deviation above 0.5 LSB with the fitted table");
      tb_log::check(peak_fit <= 1.0, "peak deviation above 1 LSB with the fitted table");
      tb_log::check(rlm_fit >= 0.98, "RLM below 0.98 with the fitted table");
    endtask
  endclass

endpackage
