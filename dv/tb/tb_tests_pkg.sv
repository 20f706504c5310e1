// =============================================================================
// tb_tests_pkg.sv : lane tests selected by +TEST
// =============================================================================

`timescale 1ns / 10ps

package tb_tests_pkg;

  import dm_pkg::*;
  import tb_lane_pkg::*;

  class tb_runner;
    lane_vif_t    vif;
    tb_env        env;
    string        test;
    int unsigned  seed;
    longint       vectors;
    int           dp_ctrl;
    int           ctrl;

    // Field masks from the register header
    int unsigned  LANE_EN, OUT_EN, PRBS_EN, HOST_LOCK, COEF_OWNER;
    int unsigned  PRECODE_EN, PATH_MLSE, THR_DERIVED, APPLY;
    int unsigned  ST_LOS, ST_PRBS_LOCK, ST_LOCKED, ST_OWNER, ST_PENDING, ST_LANE_RESET;
    int unsigned  ST_OUT_ACTIVE;
    int unsigned  IRQ_LOS, IRQ_PRBS, IRQ_DROP, IRQ_REFUSE, IRQ_DONE, IRQ_LOCK;
    int unsigned  COMMIT, PUBLISH;

    // Coefficient sets of the test
    int           coef_a[TAPS];
    int           coef_b[TAPS];
    int           cursor_a;
    int           cursor_b;
    int           scale;

    function new(lane_vif_t vif);
      longint limit = 200000;
      this.vif = vif;
      void'($value$plusargs("TIMEOUT=%d", limit));
      env = new(vif, limit);
      env.trace = $test$plusargs("TRACE");
    endfunction

    // -------------------------------------------------------------------------
    // Entry
    // -------------------------------------------------------------------------
    task run();
      seed    = 1;
      vectors = 0;
      if (!$value$plusargs("TEST=%s", test)) test = "";
      void'($value$plusargs("SEED=%d", seed));
      void'($value$plusargs("VECTORS=%d", vectors));
      tb_rand_seed(seed);
      tb_regs::load();
      load_fields();
      if (tb_bt_open(LANES) != 0) tb_log::error("bit-true model did not open");
      $display("INFO    test %s, seed %0d, lane width %0d", test, seed, LANES);

      fork
        env.dog.run();
      join_none

      case (test)
        "bitexact_p0":     t_bitexact(0);
        "bitexact_p1":     t_bitexact(1);
        "bitexact_p2":     t_bitexact(2);
        "throughput":      t_throughput();
        "latency":         t_latency();
        "regs_reset":      t_regs_reset();
        "regs_access":     t_regs_access();
        "backpressure_in": t_backpressure_in();
        "backpressure_out": t_backpressure_out();
        "disable_drain":   t_disable_drain();
        "reenable":        t_reenable();
        "reset_lane":      t_reset_lane();
        "reset_regs":      t_reset_regs();
        "sat_slice":       t_sat_slice();
        "los_return":      t_los_return();
        "pi_wrap":         t_pi_wrap();
        "precode_burst":   t_precode_burst();
        "ownership":       t_ownership();
        default:           tb_log::error($sformatf("unknown test '%s'", test));
      endcase
      finish();
    endtask

    function void load_fields();
      LANE_EN       = tb_field_mask("CTRL.LANE_EN");
      OUT_EN        = tb_field_mask("CTRL.OUT_EN");
      PRBS_EN       = tb_field_mask("CTRL.PRBS_EN");
      HOST_LOCK     = tb_field_mask("CTRL.HOST_LOCK");
      COEF_OWNER    = tb_field_mask("CTRL.COEF_OWNER");
      PRECODE_EN    = tb_field_mask("DP_CTRL.PRECODE_EN");
      PATH_MLSE     = tb_field_mask("DP_CTRL.PATH_MLSE");
      THR_DERIVED   = tb_field_mask("DP_CTRL.THR_DERIVED");
      APPLY         = tb_field_mask("UPDATE.APPLY");
      ST_LOS        = tb_field_mask("STATUS.LOS");
      ST_PRBS_LOCK  = tb_field_mask("STATUS.PRBS_LOCK");
      ST_LOCKED     = tb_field_mask("STATUS.LOCKED");
      ST_OWNER      = tb_field_mask("STATUS.OWNER");
      ST_PENDING    = tb_field_mask("STATUS.COMMIT_PENDING");
      ST_LANE_RESET = tb_field_mask("STATUS.LANE_RESET");
      ST_OUT_ACTIVE = tb_field_mask("STATUS.OUT_ACTIVE");
      IRQ_LOS       = tb_field_mask("IRQ.LOS_CHANGE");
      IRQ_PRBS      = tb_field_mask("IRQ.PRBS_CHANGE");
      IRQ_DROP      = tb_field_mask("IRQ.OUT_DROP");
      IRQ_REFUSE    = tb_field_mask("IRQ.COEF_REFUSE");
      IRQ_DONE      = tb_field_mask("IRQ.COMMIT_DONE");
      IRQ_LOCK      = tb_field_mask("IRQ.LOCK_CHANGE");
      COMMIT        = tb_field_mask("COEF_CMD.COMMIT");
      PUBLISH       = tb_field_mask("COEF_CMD.PUBLISH");
    endfunction

    task finish();
      env.run(4);
      $display("SUMMARY vectors at ffe_out %0d, early tap %0d, late tap %0d",
               env.sb.vectors_ffe, env.sb.vectors_early, env.sb.vectors_late);
      $display("SUMMARY beats compared %0d, APB accesses compared %0d (%0d by recent value)",
               env.sb.beats_compared, env.sb.apb_compared, env.sb.apb_tolerant);
      $display("SUMMARY model mismatches %0d, errors %0d", env.sb.mismatches, tb_log::errors);
      if (env.sb.vectors_ffe == 0 && test != "regs_reset" && test != "regs_access")
        tb_log::error("no vector was compared at ffe_out");
      if (tb_log::errors == 0) $display("TEST PASSED");
      else begin
        $display("TEST FAILED");
        $fatal(1, "%0d errors", tb_log::errors);
      end
      $finish;
    endtask

    // -------------------------------------------------------------------------
    // Helpers
    // -------------------------------------------------------------------------
    function longint length(longint default_vectors);
      return vectors > 0 ? vectors : default_vectors;
    endfunction

    function void open_channel(int profile, real snr_db = -1.0);
      if (tb_chan_open(profile, seed, LANES) != 0)
        tb_log::error($sformatf("channel profile %0d did not open", profile));
      if (snr_db > 0.0) tb_chan_set_snr(snr_db);
    endfunction

    task design_set(int cursor, output int coef[TAPS], output int level);
      if (tb_chan_design(cursor) != 0) tb_log::error("channel FFE design failed");
      for (int k = 0; k < TAPS; k++) coef[k] = tb_chan_design_coef(k);
      level = tb_chan_design_scale();
    endtask

    task load_shadow(int coef[TAPS], int cursor);
      for (int k = 0; k < TAPS; k++) env.write(tb_regs::SHADOW_COEF + 4 * k, coef[k] & 'h3ff);
      env.write(tb_regs::SHADOW_CURSOR, cursor);
    endtask

    task load_staging(int coef[TAPS], int cursor);
      for (int k = 0; k < TAPS; k++) env.write(tb_regs::STAGING_COEF + 4 * k, coef[k] & 'h3ff);
      env.write(tb_regs::STAGING_CURSOR, cursor);
    endtask

    task commit();
      env.write(tb_regs::COEF_CMD, COMMIT);
    endtask

    task apply();
      env.write(tb_regs::UPDATE, APPLY);
    endtask

    task set_dp_ctrl(int value);
      dp_ctrl = value;
      env.write(tb_regs::DP_CTRL, value);
    endtask

    task set_ctrl(int value);
      ctrl = value;
      env.write(tb_regs::CTRL, value);
    endtask

    task slicer_derived(int level, int margin);
      env.write(tb_regs::SLICER_CFG, tb_regs::field("SLICER_CFG.SCALE", level) |
                tb_regs::field("SLICER_CFG.MARGIN", margin));
      set_dp_ctrl(dp_ctrl | THR_DERIVED);
      apply();
    endtask

    task enable_all();
      set_ctrl(LANE_EN | OUT_EN | PRBS_EN | HOST_LOCK);
    endtask

    // Designed channel: reset, equalizer from the channel model, derived
    // thresholds, output and checker on
    task bring_up(int profile, int cursor, real snr_db = -1.0, int margin = 16);
      open_channel(profile, snr_db);
      env.reset_both();
      dp_ctrl = 0;
      ctrl    = 0;
      cursor_a = cursor;
      design_set(cursor, coef_a, scale);
      load_shadow(coef_a, cursor);
      commit();
      slicer_derived(scale, margin);
      enable_all();
      tb_log::info($sformatf("profile %s, cursor %0d, level scale %0d", tb_chan_name(profile),
                             cursor, scale));
    endtask

    // Noiseless channel with the identity set, so every beat is known exactly
    task bring_up_ideal();
      open_channel(3);
      env.reset_both();
      dp_ctrl = 0;
      ctrl    = 0;
      scale   = 128;
      slicer_derived(scale, 16);
      env.tracker.enabled = 1;

      // Vectors in flight at the APPLY would be written with the old
      // thresholds, so writing starts only once they have left
      env.run(LANE_LATENCY + 4);
      enable_all();
    endtask

    task read_field(int addr, int unsigned mask, output int unsigned value);
      int unsigned word;
      env.read(addr, word);
      value = (word & mask) >> $clog2(mask & -mask);
    endtask

    task wait_empty(int limit = 100);
      int count = 0;
      while (vif.tvalid && count < limit) begin
        env.step();
        count++;
      end
      if (vif.tvalid) tb_log::error("stream did not drain");
    endtask

    function void report_data(string what);
      tb_log::figure($sformatf("%s: %0d beats checked against the transmitter, %0d bit errors, BER %.3e (%0d skipped)",
                               what, env.sb.data_beats, env.sb.data_errors, env.sb.ber(),
                               env.sb.data_skipped));
    endfunction

    task report_prbs(output int unsigned errors, output int unsigned beats);
      env.read(tb_regs::PRBS_ERRORS, errors);
      env.read(tb_regs::PRBS_BEATS, beats);
      tb_log::figure($sformatf("lane PRBS31 checker: %0d bit errors over %0d vectors, BER %.3e",
                               errors, beats, beats ? real'(errors) / (real'(beats) * TDATA_W) :
                               0.0));
    endtask

    // -------------------------------------------------------------------------
    // bitexact_p0, bitexact_p1, bitexact_p2
    // -------------------------------------------------------------------------
    // The channel runs at the profile's own SNR, where the channel model
    // states an integer-slicer BER below 1e-5.
    task t_bitexact(int profile);
      int unsigned errors;
      int unsigned beats;
      int unsigned status;
      real         limit = 1.0e-5;

      bring_up(profile, 8);

      // Slice faults in the ADC, corrected at the ingress
      if (profile == 1) begin
        tb_chan_set_slice_offset(4, 3.0);
        tb_chan_set_slice_gain(9, 1.05);
        env.write(tb_regs::INGRESS_SLICE + 4 * 4, tb_regs::field("INGRESS_SLICE.OFFSET", -6 & 'hff)
                  | tb_regs::field("INGRESS_SLICE.GAIN", 512));
        env.write(tb_regs::INGRESS_SLICE + 4 * 9, tb_regs::field("INGRESS_SLICE.GAIN", 488));
        apply();
      end
      if (profile == 2) begin
        tb_chan_set_early(7, 1);
        tb_chan_set_early(30, 1);
        env.write(tb_regs::INGRESS_SLICE + 4 * 7, tb_regs::field("INGRESS_SLICE.GAIN", 512) |
                  tb_regs::field("INGRESS_SLICE.ALIGN", 1));
        env.write(tb_regs::INGRESS_SLICE + 4 * 30, tb_regs::field("INGRESS_SLICE.GAIN", 512) |
                  tb_regs::field("INGRESS_SLICE.ALIGN", 1));
        apply();
      end
      env.run(100);
      env.sb.check_data = 1;
      env.run(length(6000));
      report_prbs(errors, beats);
      env.read(tb_regs::STATUS, status);
      report_data(tb_chan_name(profile));

      if (env.sb.data_beats < length(6000) - 200)
        tb_log::error($sformatf("only %0d beats checked against the transmitter",
                                env.sb.data_beats));
      if (env.sb.data_delta != 0)
        tb_log::error($sformatf("decoded symbols sit %0d positions off the transmitted ones",
                                env.sb.data_delta));
      if (env.sb.ber() > limit)
        tb_log::error($sformatf("BER %.3e above %.1e", env.sb.ber(), limit));
      if (!(status & ST_PRBS_LOCK)) tb_log::error("PRBS checker not locked");
      if (beats == 0) tb_log::error("PRBS checker counted no vector");
    endtask

    // -------------------------------------------------------------------------
    // throughput
    // -------------------------------------------------------------------------
    // Two sets for the noiseless channel: a unit main tap at different cursors
    // with small random side taps, so y changes with every commit while the
    // decisions keep a wide margin
    function void ideal_set(int cursor, output int coef[TAPS]);
      foreach (coef[k]) coef[k] = 0;
      coef[cursor] = 256;
      for (int i = 0; i < 4; i++) coef[tb_rand_range(0, TAPS - 1)] += tb_rand_range(-6, 6);
    endfunction

    task t_throughput();
      longint start;
      longint first_vector;
      int     actions[8];
      int     count;

      bring_up_ideal();
      cursor_a = 0;
      cursor_b = 12;
      ideal_set(cursor_a, coef_a);
      ideal_set(cursor_b, coef_b);
      env.run(80);
      env.watch_flow = 1;
      start          = env.cycle;
      first_vector   = env.tracker.last_vector;

      while (env.cycle - start < length(10000)) begin
        case (tb_rand_range(0, 7))
          0: begin
            // Host commit with a cursor change
            if (tb_rand_chance(50)) load_shadow(coef_b, cursor_b);
            else load_shadow(coef_a, cursor_a);
            commit();
            actions[0]++;
          end
          1: begin
            if (tb_rand_chance(50)) load_staging(coef_a, tb_rand_chance(50) ? cursor_a : cursor_b);
            else load_staging(coef_b, tb_rand_chance(50) ? cursor_a : cursor_b);
            env.write(tb_regs::COEF_CMD, tb_rand_chance(30) ? (PUBLISH | COMMIT) : PUBLISH);
            actions[1]++;
          end
          2: begin
            // Explicit thresholds equal to the derived ones
            env.write(tb_regs::SLICER_THR_LO, -2 * scale);
            env.write(tb_regs::SLICER_THR_MID, 0);
            env.write(tb_regs::SLICER_THR_HI, 2 * scale);
            set_dp_ctrl(tb_rand_chance(50) ? (dp_ctrl ^ THR_DERIVED) : (dp_ctrl | PATH_MLSE));
            apply();
            actions[2]++;
          end
          3: begin
            env.write(tb_regs::SLICER_CFG, tb_regs::field("SLICER_CFG.SCALE", scale) |
                      tb_regs::field("SLICER_CFG.MARGIN", tb_rand_range(0, 200)));
            apply();
            actions[3]++;
          end
          4: begin
            // Corrections that keep the eye open
            int slice = tb_rand_range(0, SLICES - 1);
            env.write(tb_regs::INGRESS_SLICE + 4 * slice,
                      tb_regs::field("INGRESS_SLICE.OFFSET", tb_rand_range(-8, 8) & 'hff) |
                      tb_regs::field("INGRESS_SLICE.GAIN", tb_rand_range(480, 560)));
            apply();
            actions[4]++;
          end
          5: begin
            env.write(tb_regs::DP_CTRL, dp_ctrl, 4'(tb_rand_u32()));
            env.write(tb_regs::PRBS_CTRL, tb_rand_chance(50));
            env.write(tb_regs::OUT_CTRL, 1);
            apply();
            actions[5]++;
          end
          6: begin
            env.write(tb_regs::SKEW_TRIM + 4 * tb_rand_range(0, SLICES - 1), tb_rand_u32());
            env.write(tb_regs::PI_MANUAL, tb_rand_range(0, 20));
            env.write(tb_regs::IRQ_STATUS, 'h3f);
            actions[6]++;
          end
          default: begin
            env.run(tb_rand_range(1, 40));
            actions[7]++;
          end
        endcase
      end
      env.watch_flow = 0;

      count = int'(env.tracker.last_vector - first_vector);
      tb_log::info($sformatf("actions: %0d commits, %0d publishes, %0d threshold applies, %0d margin applies, %0d ingress applies, %0d control writes, %0d trim and phase writes",
                             actions[0], actions[1], actions[2], actions[3], actions[4],
                             actions[5], actions[6]));
      tb_log::figure($sformatf("throughput: %0d beats in %0d cycles with tready high, %.2f symbols per cycle",
                               env.flow_beats, env.flow_cycles,
                               real'(env.flow_beats) * LANES / real'(env.flow_cycles)));
      if (env.flow_beats != env.flow_cycles)
        tb_log::error($sformatf("%0d beats in %0d cycles", env.flow_beats, env.flow_cycles));
      if (count != env.flow_beats)
        tb_log::error($sformatf("vectors advanced by %0d over %0d beats", count, env.flow_beats));
      if (env.tracker.holes != 0)
        tb_log::error($sformatf("%0d vectors missing from the stream", env.tracker.holes));
      for (int i = 0; i < 7; i++) if (actions[i] == 0) tb_log::error("an action never ran");
    endtask

    // -------------------------------------------------------------------------
    // latency
    // -------------------------------------------------------------------------
    task t_latency();
      longint release_cycle;
      longint first_beat;
      int     wait_count;

      bring_up_ideal();
      env.run(200);
      tb_log::figure($sformatf("latency, adc_sample to beat with tready high: %0d to %0d cycles (LANE_LATENCY %0d)",
                               env.tracker.latency_min, env.tracker.latency_max, LANE_LATENCY));
      if (env.tracker.latency_min != LANE_LATENCY || env.tracker.latency_max != LANE_LATENCY)
        tb_log::error("latency differs from LANE_LATENCY");
      if (env.tracker.beats < 100) tb_log::error("too few beats");

      // First vector after rst_n
      env.rst_n = 0;
      env.run(5);
      env.rst_n = 1;
      release_cycle = env.cycle;
      first_beat = -1;
      wait_count = 0;
      while (first_beat < 0 && wait_count < 100) begin
        env.step();
        wait_count++;
        if (env.sink.accepted) first_beat = env.sink.last.cycle;
      end
      if (first_beat < 0) tb_log::error("no beat after rst_n");
      else begin
        tb_log::figure($sformatf("latency, first vector after rst_n to its beat: %0d cycles",
                                 first_beat - release_cycle));
        if (env.tracker.last_vector != release_cycle)
          tb_log::error($sformatf("first beat after rst_n carries vector %0d, expected %0d",
                                  env.tracker.last_vector, release_cycle));
        if (first_beat - release_cycle != LANE_LATENCY)
          tb_log::error("first beat after rst_n not at LANE_LATENCY");
      end

      // Stall cycles add latency one for one
      env.tracker.reset_figures();
      env.sink.set_contract(100);
      env.run(20);
      env.sink.mode = tb_axis_sink::READY_HIGH;
      env.run(20);
      tb_log::figure($sformatf("latency after %0d stall cycles: %0d cycles", env.sink.stalls,
                               env.tracker.last_latency));
      if (env.tracker.last_latency != LANE_LATENCY + OUT_FIFO_DEPTH)
        tb_log::error("stall cycles did not add one cycle each");
    endtask

    // -------------------------------------------------------------------------
    // regs_reset
    // -------------------------------------------------------------------------
    // Every register and array entry against the reset value of the header,
    // then kept through rst_n and restored by presetn
    // Lane status and counters survive presetn, so after presetn alone only
    // the register file's own bits are held to the header here.
    task check_all_resets(string what, bit lane_in_reset, bit lane_kept = 0);
      int count = tb_reg_count();
      for (int i = 0; i < count; i++) begin
        string       name = tb_reg_name(i);
        int          base = tb_reg_addr(name);
        int          access = tb_reg_access(name);
        int unsigned expected;
        int unsigned mask;
        if (lane_kept && (name == "IRQ_STATUS" || name == "PRBS_ERRORS" ||
                          name == "PRBS_BEATS" || name == "OUT_DROPS"))
          continue;
        mask = 32'hffff_ffff;
        if (lane_kept && name == "STATUS") mask = ST_OWNER | ST_PENDING | ST_LOCKED;
        for (int e = 0; e < tb_reg_entries(name); e++) begin
          expected = access == ACC_WO ? 0 : tb_reg_reset(name, e);
          if (name == "STATUS" && lane_in_reset) expected |= ST_LANE_RESET;
          env.read_check(base + 4 * e, expected, $sformatf("%s %s[%0d]", what, name, e), mask);
        end
      end
    endtask

    task t_regs_reset();
      int unsigned pattern[int];
      string       names[int];
      open_channel(3);
      env.rst_n   = 0;
      env.presetn = 0;
      env.run(4);
      env.presetn = 1;
      check_all_resets("reset, rst_n low", 1);
      env.rst_n = 1;
      env.run(2);
      check_all_resets("reset", 0);

      // Writable registers keep their values through rst_n
      for (int i = 0; i < tb_reg_count(); i++) begin
        string name = tb_reg_name(i);
        if (tb_reg_access(name) != ACC_RW) continue;
        for (int e = 0; e < tb_reg_entries(name); e++) begin
          int addr = tb_reg_addr(name) + 4 * e;
          pattern[addr] = tb_rand_u32();
          names[addr]   = name;
          if (name == "CTRL") pattern[addr] &= ~COEF_OWNER;
          env.write(addr, pattern[addr]);
        end
      end
      tb_log::info($sformatf("LOS_THRESH 0x%08h, LOS_TIME 0x%08h, CTRL 0x%08h before rst_n",
                             pattern[tb_regs::LOS_THRESH], pattern[tb_regs::LOS_TIME],
                             pattern[tb_regs::CTRL]));
      env.rst_n = 0;
      env.run(3);
      env.rst_n = 1;
      env.run(2);
      foreach (pattern[addr]) env.read_check(addr, readback(names[addr], pattern[addr]),
                                              {"kept through rst_n ", names[addr]});

      env.presetn = 0;
      env.run(3);
      env.presetn = 1;
      env.run(1);
      check_all_resets("after presetn", 0, 1);
    endtask

    // -------------------------------------------------------------------------
    // regs_access
    // -------------------------------------------------------------------------
    function int unsigned readback(string name, int unsigned stored);
      int bits = tb_reg_sign_bits(name);
      int unsigned value = stored & tb_reg_mask(name);
      if (bits > 0 && value[bits-1]) value |= ~((32'd1 << bits) - 1);
      return value;
    endfunction

    function int unsigned byte_merge(int unsigned old_value, int unsigned new_value,
                                     bit [3:0] strb);
      int unsigned mask = 0;
      for (int b = 0; b < 4; b++) if (strb[b]) mask |= 32'hff << (8 * b);
      return (old_value & ~mask) | (new_value & mask);
    endfunction

    task t_regs_access();
      int unsigned data;
      int unsigned stored;
      int unsigned prior;
      int          unmapped[$];
      longint      apply_cycle;
      longint      write_cycle;
      int          errors_before;

      // RW registers with random data and strobes. Fields with side effects
      // on the lane are left at values that keep it quiet.
      open_channel(3);
      env.reset_both();
      for (int i = 0; i < tb_reg_count(); i++) begin
        string name = tb_reg_name(i);
        if (tb_reg_access(name) != ACC_RW) continue;
        for (int e = 0; e < tb_reg_entries(name); e++) begin
          int addr = tb_reg_addr(name) + 4 * e;
          stored = tb_reg_reset(name, e);
          repeat (3) begin
            int unsigned value = tb_rand_u32();
            bit [3:0]    strb = 4'(tb_rand_u32());
            if (name == "CTRL") value &= ~COEF_OWNER;
            env.write_check(addr, value, 0, name, strb);
            stored = byte_merge(stored, value, strb);
            env.read_check(addr, readback(name, stored), $sformatf("%s[%0d] strobes %04b", name,
                                                                   e, strb));
          end
        end
      end

      // RO: error and no change; WO: reads 0
      env.write(tb_regs::CTRL, 0);
      for (int i = 0; i < tb_reg_count(); i++) begin
        string name = tb_reg_name(i);
        int    addr = tb_reg_addr(name);
        int    access = tb_reg_access(name);
        if (access == ACC_RO) begin
          env.read(addr, prior);
          env.write_check(addr, ~prior, 1, {"RO write ", name});
          if (name != "STATUS" && name != "OUT_STATUS")
            env.read_check(addr, prior, {"RO unchanged ", name});
        end
        if (access == ACC_WO) env.read_check(addr, 0, {"WO reads 0 ", name});
      end

      // No strobe: no error, no change
      env.read(tb_regs::PI_MANUAL, prior);
      env.write_check(tb_regs::PI_MANUAL, ~prior, 0, "no strobe", 4'b0000);
      env.read_check(tb_regs::PI_MANUAL, prior, "no strobe leaves PI_MANUAL");
      env.write_check(tb_regs::COEF_CMD, COMMIT, 0, "commit without strobe", 4'b1110);

      // Unmapped holes and kept ranges
      unmapped = '{'h01c, 'h028, 'h02c, 'h05c, 'h064, 'h068, 'h06c, 'h088, 'h0fc, 'hc00, 'hffc,
                   tb_reg_kept_base(), 'h4fc, 'h500, 'h600, 'h700, 'h800, 'h9fc, 'ha00,
                   tb_reg_kept_end() - 4};
      repeat (10) unmapped.push_back(tb_rand_range('h088, 'h0fc) & ~3);
      repeat (10) unmapped.push_back(tb_rand_range(tb_reg_kept_base(), 'hffc) & ~3);
      foreach (unmapped[i]) begin
        env.write_check(unmapped[i], tb_rand_u32(), 1, $sformatf("unmapped 0x%03h", unmapped[i]));
        env.read_check(unmapped[i], 0, $sformatf("unmapped 0x%03h", unmapped[i]), 32'hffff_ffff,
                       1);
      end

      // paddr[1:0] is ignored
      env.write_check(tb_regs::PI_MANUAL + 2, 'h35, 0, "unaligned write");
      env.read_check(tb_regs::PI_MANUAL + 1, 'h35, "unaligned read");
      env.write(tb_regs::PI_MANUAL, 0);

      // Interrupts: a refused request sets COEF_REFUSE, masked and unmasked
      env.write(tb_regs::IRQ_STATUS, 'h3f);
      env.write(tb_regs::IRQ_ENABLE, 0);
      env.rst_n = 0;
      env.write_check(tb_regs::COEF_CMD, PUBLISH, 1, "publish during rst_n");
      env.rst_n = 1;
      env.run(2);
      env.read_check(tb_regs::IRQ_STATUS, IRQ_REFUSE, "COEF_REFUSE set", IRQ_REFUSE);
      if (vif.irq) tb_log::error("irq high with every source masked");
      env.write(tb_regs::IRQ_ENABLE, IRQ_REFUSE);
      env.run(2);
      if (!vif.irq) tb_log::error("irq low with COEF_REFUSE set and enabled");
      env.write(tb_regs::IRQ_STATUS, ~IRQ_REFUSE);
      env.read_check(tb_regs::IRQ_STATUS, IRQ_REFUSE, "W1C of other bits", IRQ_REFUSE);
      env.write(tb_regs::IRQ_STATUS, IRQ_REFUSE, 4'b1110);
      env.read_check(tb_regs::IRQ_STATUS, IRQ_REFUSE, "W1C without strobe", IRQ_REFUSE);
      env.write(tb_regs::IRQ_STATUS, IRQ_REFUSE);
      env.read_check(tb_regs::IRQ_STATUS, 0, "W1C clear", IRQ_REFUSE);
      env.run(2);
      if (vif.irq) tb_log::error("irq high after the clear");

      // A host commit sets COMMIT_DONE
      env.write(tb_regs::IRQ_ENABLE, IRQ_DONE);
      commit();
      env.run(4);
      env.read_check(tb_regs::IRQ_STATUS, IRQ_DONE, "COMMIT_DONE", IRQ_DONE);
      if (!vif.irq) tb_log::error("irq low with COMMIT_DONE set and enabled");
      env.write(tb_regs::IRQ_STATUS, 'h3f);
      env.write(tb_regs::IRQ_ENABLE, 0);

      // Shadowed fields act exactly from vector t + 2 of the APPLY
      bring_up_ideal();
      env.run(30);
      env.write(tb_regs::SLICER_THR_LO, -300);
      env.write(tb_regs::SLICER_THR_MID, 20);
      env.write(tb_regs::SLICER_THR_HI, 400);
      set_dp_ctrl(0);
      env.run(20);
      env.record = 1;
      env.write(tb_regs::UPDATE, APPLY);
      apply_cycle = env.apb.access_cycle;
      env.run(30);
      env.write(tb_regs::PI_MANUAL, 77);
      write_cycle = env.apb.access_cycle;
      env.run(5);
      env.record = 0;

      errors_before = tb_log::errors;
      foreach (env.early_y[c]) begin
        longint vector = c - 10;
        bit     later = vector >= apply_cycle + APPLY_DELAY;
        int     lo = later ? -300 : -2 * scale;
        int     mid = later ? 20 : 0;
        int     hi = later ? 400 : 2 * scale;
        for (int p = 0; p < LANES; p++) begin
          int y = $signed(env.early_y[c][Y_W*p+:Y_W]);
          int expected = y >= hi ? 3 : y >= mid ? 2 : y >= lo ? 1 : 0;
          if (env.early_sym[c][2*p+:2] != expected) begin
            tb_log::error($sformatf("vector %0d (apply in cycle %0d): y %0d sliced %0d, expected %0d",
                                    vector, apply_cycle, y, env.early_sym[c][2*p+:2], expected));
            break;
          end
        end
      end
      if (tb_log::errors == errors_before)
        tb_log::info($sformatf("thresholds changed exactly at vector %0d for an APPLY in cycle %0d",
                               apply_cycle + APPLY_DELAY, apply_cycle));
      foreach (env.pi_history[c]) begin
        int expected = c >= write_cycle + 2 ? 77 : 0;
        if (env.pi_history[c] != expected)
          tb_log::error($sformatf("pi_code %0d in cycle %0d, expected %0d (write in cycle %0d)",
                                  env.pi_history[c], c, expected, write_cycle));
      end
    endtask

    // -------------------------------------------------------------------------
    // backpressure_in
    // -------------------------------------------------------------------------
    task t_backpressure_in();
      int unsigned drops;
      bring_up_ideal();
      env.run(70);
      for (int period = 0; period < 6; period++) begin
        env.sink.set_contract(tb_rand_range(2, 30));
        env.run(length(600) / 6);
        // Next period of active writing
        set_ctrl(ctrl & ~OUT_EN);
        env.sink.mode = tb_axis_sink::READY_HIGH;
        wait_empty();
        set_ctrl(ctrl | OUT_EN);
        env.run(70);
      end
      env.read(tb_regs::OUT_DROPS, drops);
      tb_log::figure($sformatf("backpressure within the contract: %0d stall cycles, %0d beats, %0d holes, OUT_DROPS %0d",
                               env.sink.stalls, env.tracker.beats, env.tracker.holes, drops));
      if (drops != 0) tb_log::error("beats dropped within the contract");
      if (env.tracker.hole_events != 6)
        tb_log::error($sformatf("%0d holes in the delivered vectors, expected one per restart (6)",
                                env.tracker.hole_events));
      if (env.sink.stalls == 0) tb_log::error("no stall cycle was applied");
    endtask

    // -------------------------------------------------------------------------
    // backpressure_out
    // -------------------------------------------------------------------------
    task t_backpressure_out();
      int unsigned drops;
      int unsigned irq_status;
      bring_up_ideal();
      env.run(70);
      env.sink.mode    = tb_axis_sink::READY_RANDOM;
      env.sink.percent = 40;
      env.run(length(800));
      env.sink.mode = tb_axis_sink::READY_LOW;
      env.run(20);
      env.sink.mode = tb_axis_sink::READY_HIGH;
      env.run(20);
      env.read(tb_regs::OUT_DROPS, drops);
      env.read(tb_regs::IRQ_STATUS, irq_status);
      tb_log::figure($sformatf("backpressure past the contract: %0d stall cycles, %0d beats, %0d holes, %0d gap bits, OUT_DROPS %0d",
                               env.sink.stalls, env.tracker.beats, env.tracker.holes,
                               env.tracker.gaps_seen, drops));
      if (drops != env.tracker.holes)
        tb_log::error($sformatf("OUT_DROPS %0d, holes in the delivered beats %0d", drops,
                                env.tracker.holes));
      if (drops == 0) tb_log::error("no drop past the contract");
      if (!(irq_status & IRQ_DROP)) tb_log::error("OUT_DROP not set");

      // Counter clear
      env.write(tb_regs::OUT_CTRL, 1);
      env.read_check(tb_regs::OUT_DROPS, 0, "OUT_DROPS after clear");
    endtask

    // -------------------------------------------------------------------------
    // disable_drain
    // -------------------------------------------------------------------------
    // Fill the FIFO to the given depth with tready low, then stop the stream
    // by the chosen means and hold tready low before draining.
    localparam int STOP_OUT_EN = 0;
    localparam int STOP_PRESETN = 1;
    localparam int STOP_RST_N = 2;

    function string stop_name(int means);
      case (means)
        STOP_OUT_EN:  return "OUT_EN";
        STOP_PRESETN: return "presetn";
        default:      return "rst_n";
      endcase
    endfunction

    task stop_with_fifo(int fill, int means);
      int     drained;
      longint cycles;
      env.sink.mode = tb_axis_sink::READY_HIGH;
      env.run(80);
      if (fill > 1) begin
        env.sink.mode = tb_axis_sink::READY_LOW;
        env.run(fill - 1);
      end
      tb_log::info($sformatf("stop by %s with %0d beats in the FIFO", stop_name(means), fill));
      case (means)
        STOP_OUT_EN: begin
          // The access phase is the first cycle with tready low
          ctrl &= ~OUT_EN;
          env.apb.start(1, tb_regs::CTRL, ctrl, 4'hf);
          env.step();
          env.sink.mode = tb_axis_sink::READY_LOW;
          env.wait_apb();
        end
        STOP_PRESETN: begin
          env.sink.mode = tb_axis_sink::READY_LOW;
          env.presetn = 0;
          env.run(3);
          env.presetn = 1;
          ctrl        = 0;
          dp_ctrl     = 0;
        end
        STOP_RST_N: begin
          env.sink.mode = tb_axis_sink::READY_LOW;
          env.rst_n = 0;
          env.run(3);
          env.rst_n = 1;
        end
        default: ;
      endcase
      env.run(10);
      if (means == STOP_RST_N) begin
        if (vif.tvalid) tb_log::error("m_axis_tvalid high after rst_n");
      end else if (!vif.tvalid) tb_log::error({"beat withdrawn after ", stop_name(means)});

      drained = env.tracker.beats;
      env.sink.mode = tb_axis_sink::READY_HIGH;
      cycles = env.cycle;
      wait_empty();
      drained = int'(env.tracker.beats) - drained;
      tb_log::info($sformatf("%s with %0d beats: %0d beats drained in %0d cycles",
                             stop_name(means), fill, drained, env.cycle - cycles));
      env.run(5);
      if (vif.tvalid) tb_log::error({"stream restarted after ", stop_name(means)});
    endtask

    task t_disable_drain();
      bring_up_ideal();
      for (int means = STOP_OUT_EN; means <= STOP_RST_N; means++) begin
        for (int f = 0; f < 2; f++) begin
          stop_with_fifo(f == 0 ? 1 : OUT_FIFO_DEPTH + 1, means);
          // Back to a running stream for the next case
          if (means == STOP_PRESETN) slicer_derived(scale, 16);
          env.run(70);
          set_ctrl(LANE_EN | OUT_EN | PRBS_EN | HOST_LOCK);
        end
      end
      env.run(80);
    endtask

    // -------------------------------------------------------------------------
    // reenable
    // -------------------------------------------------------------------------
    task t_reenable();
      longint enable_cycle;
      longint first_cycle;
      bring_up_ideal();
      env.run(80);

      // Three stall cycles leave four beats, within the contract
      env.sink.mode = tb_axis_sink::READY_LOW;
      env.step();
      set_ctrl(ctrl & ~OUT_EN);
      env.run(3);
      set_ctrl(ctrl | OUT_EN);
      enable_cycle = env.apb.access_cycle;
      env.run(6);
      if (vif.tvalid) begin
        int unsigned occupancy;
        env.read(tb_regs::OUT_STATUS, occupancy);
        tb_log::info($sformatf("OUT_STATUS.OCCUPANCY %0d while writing waits", occupancy));
      end
      if (!vif.tvalid) tb_log::error("FIFO drained while tready was low");
      env.sink.mode = tb_axis_sink::READY_HIGH;
      first_cycle = -1;
      repeat (30) begin
        env.step();
        if (env.sink.accepted && env.sink.last.tuser[LANES+TUSER_GAP] && first_cycle < 0)
          first_cycle = env.cycle - 1;
      end
      env.run(100);
      if (first_cycle < 0) tb_log::error("no gap-marked beat after the enable");
      else
        tb_log::info($sformatf("enable in cycle %0d, first gap-marked beat in cycle %0d",
                               enable_cycle, first_cycle));
      if (env.tracker.holes == 0) tb_log::error("no vector skipped while writing waited");
    endtask

    // -------------------------------------------------------------------------
    // reset_lane
    // -------------------------------------------------------------------------
    task t_reset_lane();
      int unsigned status;
      int unsigned coef_status;
      int unsigned later;
      bring_up_ideal();
      env.run(100);

      // rst_n alone in mid-traffic, with refused lane requests
      env.read(tb_regs::COEF_STATUS, coef_status);
      env.rst_n = 0;
      env.run(2);
      env.read_check(tb_regs::STATUS, ST_LANE_RESET, "LANE_RESET", ST_LANE_RESET);
      env.write_check(tb_regs::COEF_CMD, COMMIT, 1, "commit during rst_n");
      env.write_check(tb_regs::COEF_CMD, PUBLISH, 1, "publish during rst_n");
      env.write_check(tb_regs::COEF_CMD, COMMIT | PUBLISH, 1, "commit and publish during rst_n");
      env.write_check(tb_regs::PI_MANUAL, 0, 0, "register write during rst_n");
      env.read_check(tb_regs::COEF_STATUS, coef_status, "nothing committed during rst_n",
                     32'hffff_fffe);

      // Commit in the first cycle after rst_n, tready high
      env.sink.mode = tb_axis_sink::READY_HIGH;
      env.apb.start(1, tb_regs::COEF_CMD, COMMIT, 4'hf);
      env.step();
      env.rst_n = 1;
      env.step();
      if (env.apb.done !== 1 || env.apb.access_cycle != env.cycle - 1)
        tb_log::error("access in the first cycle after rst_n did not complete");
      else if (env.apb.err) tb_log::error("commit in the first cycle after rst_n refused");
      env.run(100);
      env.read(tb_regs::COEF_STATUS, later);
      if (later >> 16 != (coef_status >> 16) + 1)
        tb_log::error("commit after rst_n not counted");

      // Stream recovered with the gap bit and no further holes
      if (env.tracker.gaps_seen < 2) tb_log::error("no gap-marked beat after rst_n");
      env.read(tb_regs::STATUS, status);
      if (status & ST_LANE_RESET) tb_log::error("LANE_RESET still set");
    endtask

    // -------------------------------------------------------------------------
    // reset_regs
    // -------------------------------------------------------------------------
    task t_reset_regs();
      int unsigned data;
      bring_up_ideal();
      env.write(tb_regs::PI_MANUAL, 'h2a);
      env.write(tb_regs::IRQ_ENABLE, 'h3f);
      env.run(100);

      // presetn alone with a transfer waiting through it and tready low, so
      // a beat waits for the first cycle after presetn
      env.sink.mode = tb_axis_sink::READY_LOW;
      env.presetn = 0;
      env.step();
      env.apb.start(0, tb_regs::PI_MANUAL, 0, 0);
      env.run(4);
      if (env.apb.done) tb_log::error("transfer completed while presetn was low");
      env.presetn   = 1;
      env.sink.mode = tb_axis_sink::READY_HIGH;
      env.step();
      if (!env.sink.accepted) tb_log::error("no beat in the first cycle after presetn");
      if (!env.apb.done || env.apb.access_cycle != env.cycle - 1)
        tb_log::error("access in the first cycle after presetn did not complete");
      else if (env.apb.rdata != 0) tb_log::error("PI_MANUAL not reset by presetn");
      env.wait_apb();
      ctrl    = 0;
      dp_ctrl = 0;

      // Lane state kept, output drains and stops
      wait_empty();
      env.read_check(tb_regs::CTRL, 0, "CTRL after presetn");
      env.read_check(tb_regs::ACTIVE_COEF, 'h100, "active bank after presetn");
      env.run(20);
      if (vif.tvalid) tb_log::error("stream runs after presetn");
      if (vif.pi_code != 0) tb_log::error("pi_code not reset by presetn");

      // Back to traffic
      slicer_derived(scale, 16);
      env.run(LANE_LATENCY + 4);
      enable_all();
      env.run(100);
      if (env.tracker.beats < 150) tb_log::error("stream did not resume");
      env.read(tb_regs::STATUS, data);
    endtask

    // -------------------------------------------------------------------------
    // sat_slice
    // -------------------------------------------------------------------------
    task t_sat_slice();
      bring_up(0, 8);
      env.run(200);
      tb_chan_set_saturate(5, 1);
      env.run(200);
      tb_chan_set_saturate(5, -1);
      env.run(200);
      tb_chan_set_saturate(5, 2);
      tb_chan_set_saturate(21, 1);
      env.run(length(300));
      tb_chan_set_saturate(5, 0);
      tb_chan_set_saturate(21, 0);
      env.run(LANE_LATENCY + 40);
      env.sb.check_data = 1;
      env.run(400);
      report_data("after saturation");
      if (env.sb.data_beats < 300 || env.sb.ber() > 1.0e-5)
        tb_log::error("data did not recover after the saturation ended");
    endtask

    // -------------------------------------------------------------------------
    // los_return
    // -------------------------------------------------------------------------
    task wait_status(int unsigned mask, int unsigned value, int limit, string what);
      int unsigned status;
      int          count = 0;
      do begin
        env.read(tb_regs::STATUS, status);
        count++;
      end while ((status & mask) != value && count < limit);
      if ((status & mask) != value) tb_log::error({what, " not seen in STATUS"});
      else tb_log::info({what, " seen"});
    endtask

        task t_los_return();
      int unsigned irq_status;
      int unsigned status;
      open_channel(0);
      env.reset_both();
      env.write(tb_regs::LOS_TIME, tb_regs::field("LOS_TIME.WIN_LOG2", 3) |
                tb_regs::field("LOS_TIME.ASSERT_COUNT", 2) |
                tb_regs::field("LOS_TIME.RELEASE_COUNT", 3));
      env.write(tb_regs::IRQ_ENABLE, IRQ_LOS);
      design_set(8, coef_a, scale);
      load_shadow(coef_a, 8);
      commit();
      slicer_derived(scale, 16);
      enable_all();
      wait_status(ST_LOS, 0, 100, "LOS release");
      env.read(tb_regs::IRQ_STATUS, irq_status);
      if (!(irq_status & IRQ_LOS)) tb_log::error("LOS_CHANGE not set on release");
      if (!vif.irq) tb_log::error("irq low with LOS_CHANGE enabled");
      env.write(tb_regs::IRQ_STATUS, IRQ_LOS);
      env.run(200);

      tb_chan_set_los(1);
      wait_status(ST_LOS, ST_LOS, 100, "LOS assert");
      env.read(tb_regs::IRQ_STATUS, irq_status);
      if (!(irq_status & IRQ_LOS)) tb_log::error("LOS_CHANGE not set on assert");
      env.write(tb_regs::IRQ_STATUS, IRQ_LOS);
      env.run(100);

      tb_chan_set_los(0);
      wait_status(ST_LOS, 0, 100, "LOS release after return");
      env.read(tb_regs::IRQ_STATUS, irq_status);
      if (!(irq_status & IRQ_LOS)) tb_log::error("LOS_CHANGE not set after return");
      env.run(100);
      env.sb.check_data = 1;
      env.run(length(500));
      report_data("after signal return");
            if (env.sb.data_errors > 0 || env.sb.data_beats < length(500) - 100)
        tb_log::error("data did not recover after the signal returned");

      // Lane reset with the signal gone: the first window after rst_n judges
      // only its own vectors, so one high window would release LOS here
      env.sb.check_data = 0;
      tb_chan_set_los(1);
      env.write(tb_regs::LOS_TIME, tb_regs::field("LOS_TIME.WIN_LOG2", 2) |
                tb_regs::field("LOS_TIME.ASSERT_COUNT", 200) |
                tb_regs::field("LOS_TIME.RELEASE_COUNT", 1));
      env.rst_n = 0;
      env.run(4);
      env.rst_n = 1;
      env.run(60);
      env.read(tb_regs::STATUS, status);
      if (!(status & ST_LOS)) tb_log::error("LOS released after rst_n without a signal");
    endtask

    // -------------------------------------------------------------------------
    // pi_wrap
    // -------------------------------------------------------------------------
    task t_pi_wrap();
      int codes[$];
      bring_up(0, 8);
      env.run(100);
      codes = '{127, 126, 124, 120, 124, 126, 127, 0, 1, 3, 6, 3, 1, 0, 127, 126, 127, 0, 2, 0};
      env.record = 1;
      foreach (codes[i]) begin
        env.write(tb_regs::PI_MANUAL, codes[i]);
        env.run(tb_rand_range(3, 30));
        if (vif.pi_code != codes[i])
          tb_log::error($sformatf("pi_code %0d after writing %0d", vif.pi_code, codes[i]));
      end
      env.record = 0;
      env.run(200);
      env.sb.check_data = 1;
      env.run(300);
      report_data("after the phase returned to 0");
    endtask

    // -------------------------------------------------------------------------
    // precode_burst
    // -------------------------------------------------------------------------
    // Flags of each beat against the late tap of the same vector, so the
    // decoder rule is checked apart from the model.
    bit [LANES-1:0] late_rel[longint];
    longint         flag_checks;
    longint         unreliable;
    longint         precode_from;
    bit             precode_old;
    bit             precode_new;

    task switch_precode(bit on);
      tb_chan_set_precoder(on);
      set_dp_ctrl(on ? (dp_ctrl | PRECODE_EN) : (dp_ctrl & ~PRECODE_EN));
      apply();
      precode_old  = precode_new;
      precode_new  = on;
      precode_from = env.apb.access_cycle + APPLY_DELAY;
    endtask

    task run_flags(longint cycles);
      repeat (cycles) begin
        env.step();
        if (vif.late_valid) late_rel[env.cycle-1-60] = vif.late_rel;
        if (env.sink.accepted && env.sink.last.tuser[LANES+TUSER_LOCK]) begin
          longint v = env.sb.exp_vector;
          bit precode = v >= precode_from ? precode_new : precode_old;
          if (late_rel.exists(v) && late_rel.exists(v - 1)) begin
            bit [LANES-1:0] rel = late_rel[v];
            bit [LANES-1:0] expected = precode ? rel & {rel[LANES-2:0], late_rel[v-1][LANES-1]} :
                                                 rel;
            flag_checks++;
            for (int p = 0; p < LANES; p++) if (!rel[p]) unreliable++;
            if (env.sink.last.tuser[LANES-1:0] !== expected)
              tb_log::error($sformatf("flags of vector %0d break the decoder rule (precoding %0b)",
                                      v, precode));
          end
          if (late_rel.exists(v - 4)) late_rel.delete(v - 4);
        end
      end
    endtask

    task t_precode_burst();
      longint boundary;
      bring_up(0, 8, tb_chan_snr_ber1e4(0) + 2.0, 40);
      precode_from = 0;

      // Precoding off, burst across a vector boundary
      run_flags(200);
      boundary = (tb_chan_vectors() + 20) * LANES;
      tb_chan_set_burst(boundary - 3, 7);
      run_flags(200);

      // Precoding on at both ends, then the same burst
      switch_precode(1);
      run_flags(200);
      boundary = (tb_chan_vectors() + 20) * LANES;
      tb_chan_set_burst(boundary - 4, 9);
      run_flags(length(400));
      tb_log::figure($sformatf("decoder flags checked on %0d beats, %0d unreliable symbols",
                               flag_checks, unreliable));
      if (flag_checks < 500) tb_log::error("too few beats with flags checked");
      if (unreliable == 0) tb_log::error("no unreliable symbol was seen");

      // And off again
      switch_precode(0);
      run_flags(200);
    endtask

    // -------------------------------------------------------------------------
    // ownership
    // -------------------------------------------------------------------------
    task t_ownership();
      int unsigned shadow[TAPS];
      int unsigned status;
      int unsigned coef_status;
      int unsigned irq_status;
      int          level_b;

      bring_up(0, 8);
      cursor_b = 12;
      design_set(cursor_b, coef_b, level_b);
      env.run(80);
      env.sb.check_data = 1;

      // Adaptation ownership refuses host shadow writes and commits
      set_ctrl(ctrl | COEF_OWNER);
      env.read_check(tb_regs::STATUS, ST_OWNER, "owner is adaptation", ST_OWNER);
      env.write(tb_regs::IRQ_STATUS, 'h3f);
      for (int k = 0; k < TAPS; k++) env.read(tb_regs::SHADOW_COEF + 4 * k, shadow[k]);
      env.read(tb_regs::COEF_STATUS, coef_status);
      load_staging(coef_b, cursor_b);
      env.write_check(tb_regs::SHADOW_COEF + 4 * 3, 'h155, 1, "shadow write under adaptation");
      env.write_check(tb_regs::SHADOW_CURSOR, 3, 1, "shadow cursor under adaptation");
      env.write_check(tb_regs::COEF_CMD, COMMIT, 1, "commit under adaptation");
      env.write_check(tb_regs::COEF_CMD, COMMIT | PUBLISH, 1, "commit and publish under adaptation");
      env.run(4);
      for (int k = 0; k < TAPS; k++)
        env.read_check(tb_regs::SHADOW_COEF + 4 * k, shadow[k], $sformatf("shadow tap %0d kept", k));
      env.read_check(tb_regs::SHADOW_CURSOR, 8, "shadow cursor kept");
      env.read_check(tb_regs::COEF_STATUS, coef_status, "no commit under adaptation");
      env.read_check(tb_regs::IRQ_STATUS, IRQ_REFUSE, "COEF_REFUSE", IRQ_REFUSE);
      env.read_check(tb_regs::PRESET_CURSOR, 0, "no publish from a refused write");

      // Staging and publish stay with the host
      env.write_check(tb_regs::COEF_CMD, PUBLISH, 0, "publish under adaptation");
      env.run(4);
      env.read_check(tb_regs::PRESET_CURSOR, cursor_b, "preset published");

      // Back to the host, then an owner change at the earliest access after a
      // commit (the model decides whether that commit is still pending)
      set_ctrl(ctrl & ~COEF_OWNER);
      env.read_check(tb_regs::STATUS, 0, "owner is host", ST_OWNER);
      load_shadow(coef_b, cursor_b);
      env.write(tb_regs::COEF_CMD, COMMIT);
      env.apb.start(1, tb_regs::CTRL, ctrl | COEF_OWNER, 4'hf);
      env.wait_apb();
      tb_log::info($sformatf("owner change two cycles after a commit: pslverr %0b", env.apb.err));
      if (env.apb.err) ; else ctrl |= COEF_OWNER;
      env.run(4);
      set_ctrl(ctrl & ~COEF_OWNER);
      env.read_check(tb_regs::ACTIVE_CURSOR, cursor_b, "commit took effect");

      // COMMIT and PUBLISH in one write act at one boundary
      load_shadow(coef_a, cursor_a);
      load_staging(coef_a, cursor_a);
      env.read(tb_regs::COEF_STATUS, coef_status);
      env.write_check(tb_regs::COEF_CMD, COMMIT | PUBLISH, 0, "commit and publish");
      env.run(4);
      env.read_check(tb_regs::ACTIVE_CURSOR, cursor_a, "active after commit and publish");
      env.read_check(tb_regs::PRESET_CURSOR, cursor_a, "preset after commit and publish");
      for (int k = 0; k < TAPS; k++) begin
        env.read_check(tb_regs::ACTIVE_COEF + 4 * k, readback("ACTIVE_COEF", coef_a[k]),
                       $sformatf("active tap %0d", k));
        env.read_check(tb_regs::PRESET_COEF + 4 * k, readback("PRESET_COEF", coef_a[k]),
                       $sformatf("preset tap %0d", k));
      end
      env.read(tb_regs::COEF_STATUS, status);
      if ((status >> 16) != ((coef_status >> 16) + 1) % 65536)
        tb_log::error("commit count did not advance by one");
      if (tb_regs::get("COEF_STATUS.LAST_SOURCE", status) != 3)
        tb_log::error("LAST_SOURCE is not the host");
      env.run(200);
      report_data("ownership");
      if (env.sb.data_errors > 0) tb_log::error("bit errors while owners changed");
    endtask
  endclass

endpackage
