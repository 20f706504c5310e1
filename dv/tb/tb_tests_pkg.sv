// =============================================================================
// tb_tests_pkg.sv : lane tests selected by +TEST
// =============================================================================

`timescale 1ns / 10ps

package tb_tests_pkg;

  import dm_pkg::*;
  import tb_lane_pkg::*;
  import tb_ber_pkg::*;
  import tb_loops_pkg::*;
  import tb_slip_pkg::*;
  import tb_presets_pkg::*;
  import tb_cal_pkg::*;
  import tb_mon_pkg::*;

  // Calibration and monitor registers mapped in the model
  localparam int MODEL_UNITS = 'h60;

  // Eight-state block invariant over the pushed late-tap vectors
  import "DPI-C" function void tb_mlse8_reset(input int shift, input int lanes);
  import "DPI-C" function void tb_mlse8_table(input int index, input int value);
  import "DPI-C" function void tb_mlse8_push(input longint vector, input bit [Y_BITS-1:0] y,
                                             input bit [SYM_BITS-1:0] sym, input int mlse);
  import "DPI-C" function int tb_mlse8_finish(output longint blocks, output longint events,
                                              output longint merge_events,
                                              output longint event_differs,
                                              output longint mismatched_blocks);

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
    int unsigned  MLSE_ENABLE, MLSE_CLEAR, LEVEL_FREEZE, LEVEL_INIT_CMD, ST_PATH_MLSE;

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
      dm_dpi_set_states(BUILD_STATES);
      tb_bt_set_options(MODEL_UNITS);
      $display("INFO    test %s, seed %0d, lane width %0d, %0d-state MLSE", test, seed, LANES,
               BUILD_STATES);

      fork
        env.dog.run();
      join_none

`ifdef DM_NETLIST
      // The other tests read points inside the lane, which the netlist lacks
      if (!(test inside {"bitexact_p0", "bitexact_p1", "bitexact_p2", "bitexact_mlse_p0",
                         "bitexact_mlse_p1", "bitexact_mlse_p2"})) begin
        $display("ERROR   test '%s' does not run on the netlist", test);
        $display("TEST FAILED");
        $fatal(1, "test '%s' needs points inside the lane", test);
      end
`endif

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
        "bitexact_mlse_p0": t_bitexact_mlse(0);
        "bitexact_mlse_p1": t_bitexact_mlse(1);
        "bitexact_mlse_p2": t_bitexact_mlse(2);
        "mlse_viterbi":    t_mlse_viterbi();
        "path_switch":     t_path_switch();
        "level_write":     t_level_write();
        "precode_mlse":    t_precode_mlse();
        "latency_mlse":    t_latency_mlse();
        "reset_mlse":      t_reset_mlse();
        "regs_states":     t_regs_states();
        "block_invariant": t_block_invariant();
        "ber_p0":          t_ber(0);
        "ber_p1":          t_ber(1);
        "ber_p2":          t_ber(2);
        "ber_loops_p0":    t_ber_loops(0);
        "ber_loops_p1":    t_ber_loops(1);
        "ber_loops_p2":    t_ber_loops(2);
        "acq", "cdr_wrap", "relock_commit", "relock_publish", "los_relock", "drift",
        "host_relock", "seq_timeouts", "seq_resets", "seq_limits", "cdr_limits", "throughput_relock",
        "alpha_adapt", "dither_tie", "beta_bounds":
        t_loops();
        "false_lock", "acq_at", "slip_freq", "slip_jump": t_slip();
        "bank_hold", "preset_list", "adapt_mu_write", "acq_rank_fail", "rank_order_short",
        "gear_time_write":
        t_presets();
        default:
          if (test.substr(0, 3) == "cal_") t_cal();
          else if (test.substr(0, 3) == "mon_") t_mon();
          else tb_log::error($sformatf("unknown test '%s'", test));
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
      MLSE_ENABLE    = need_field("MLSE_CTRL.ENABLE");
      MLSE_CLEAR     = need_field("MLSE_CMD.CLEAR");
      LEVEL_FREEZE   = need_field("LEVEL_CTRL.FREEZE");
      LEVEL_INIT_CMD = need_field("LEVEL_CMD.INIT");
      ST_PATH_MLSE   = need_field("STATUS.PATH_MLSE");
    endfunction

    function int unsigned need_field(string name);
      if (tb_field_lsb(name) < 0) tb_log::error($sformatf("field %s missing from the header", name));
      return tb_field_mask(name);
    endfunction

    task finish();
      // A name that matched no test has opened no channel, and a lane cycle
      // would call the channel model without one, so the run stops here.
      if (env.cycle == 0) begin
        $display("TEST FAILED");
        $fatal(1, "test '%s' ran no cycle", test);
      end
      env.run(4);
`ifdef DM_NETLIST
      $display("SUMMARY netlist: ports alone compared, over %0d cycles", env.cycle);
`else
      $display("SUMMARY vectors at ffe_out %0d, early tap %0d, mlse_out %0d, late tap %0d",
               env.sb.vectors_ffe, env.sb.vectors_early, env.sb.vectors_mlse, env.sb.vectors_late);
`endif
      $display("SUMMARY beats compared %0d, APB accesses compared %0d (%0d by recent value)",
               env.sb.beats_compared, env.sb.apb_compared, env.sb.apb_tolerant);
      $display("SUMMARY model mismatches %0d, errors %0d", env.sb.mismatches, tb_log::errors);
`ifdef DM_NETLIST
      if (env.sb.beats_compared == 0) tb_log::error("no beat was compared");
`else
      if (env.sb.vectors_ffe == 0 && !(test inside {"regs_reset", "regs_access", "regs_states"}))
        tb_log::error("no vector was compared at ffe_out");
`endif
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
      path_from.push_back(env.apb.access_cycle + APPLY_DELAY);
      path_value.push_back((dp_ctrl & PATH_MLSE) != 0);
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
    task bring_up(int profile, int cursor, real snr_db = -1.0, int margin = 16, bit precode = 0);
      open_channel(profile, snr_db);
      if (precode) tb_chan_set_precoder(1);
      env.reset_both();
      dp_ctrl = precode ? PRECODE_EN : 0;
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

      // The eight-state build runs the stream through its MLSE
      if (WIDE_BUILD) begin
        mlse_mode_init(scale);
        env.collect = 1;
      end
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
      if (WIDE_BUILD) begin
        env.collect = 0;
        check_paths();
        tb_log::figure($sformatf("throughput: beats by path: slicer %0d, MLSE %0d", path_beats[0],
                                 path_beats[1]));
        if (path_beats[1] < env.flow_beats - 200) tb_log::error("too few beats took the MLSE path");
      end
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
                          name == "PRBS_BEATS" || name == "OUT_DROPS" ||
                          name == "MLSE_MERGES" || name == "MLSE_VECTORS" ||
                          name == "ADAPT_TARGET" || name == "CAL_STATUS" ||
                          name == "CAL_SATURATED" || name == "CAL_UPDATES" ||
                          name == "CAL_VALUE"))
          continue;
        mask = 32'hffff_ffff;
        if (lane_kept && name == "STATUS") mask = ST_OWNER | ST_PENDING | ST_LOCKED;
        for (int e = 0; e < tb_reg_entries(name); e++) begin
          expected = access == ACC_WO ? 0 : tb_reg_reset(name, e);
          if (name == "LEVEL_TABLE" && expected != reset_entry(e))
            tb_log::error($sformatf("header reset of LEVEL_TABLE[%0d] is 0x%08h, datasheet %0d", e,
                                    expected, reset_entry(e)));
          if (access != ACC_WO) expected = reset_value(name, e);
          if (name == "PRESET_COEF") expected = readback(name, tb_preset_reset_value(0, e));
          if (name == "PRESET_CURSOR") expected = tb_preset_reset_value(0, TAPS);
          if (name == "STATUS" && lane_in_reset) expected |= ST_LANE_RESET;
          env.read_check(base + 4 * e, expected, $sformatf("%s %s[%0d]", what, name, e), mask);
        end
      end
    endtask

    task t_regs_reset();
      int unsigned pattern[int];
      string       names[int];
      int          entries[int];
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
          entries[addr] = e;
          if (name == "CTRL") pattern[addr] &= ~COEF_OWNER;
          if (name == "SEQ_CTRL") pattern[addr] &= ~seq_ctrl(1, 0);
          if (name == "LEVEL_CTRL") pattern[addr] |= LEVEL_FREEZE;
          env.write(addr, pattern[addr]);

          // LEVEL_TABLE and the low entries of LEVEL_WIDE are one store
          if (alias_of(addr) != addr && pattern.exists(alias_of(addr)))
            pattern[alias_of(addr)] = pattern[addr];
        end
      end
      tb_log::info($sformatf("LOS_THRESH 0x%08h, LOS_TIME 0x%08h, CTRL 0x%08h before rst_n",
                             pattern[tb_regs::LOS_THRESH], pattern[tb_regs::LOS_TIME],
                             pattern[tb_regs::CTRL]));
      env.rst_n = 0;
      env.run(3);
      env.rst_n = 1;
      env.run(2);
      // HIST_INDEX is the one writable register that rst_n resets
      foreach (pattern[addr]) begin
        int unsigned kept = names[addr] == "HIST_INDEX" ? 0 :
            readback(names[addr], pattern[addr], entries[addr]);
        env.read_check(addr, kept, $sformatf("kept through rst_n %s[%0d]", names[addr],
                                             entries[addr]));
      end

      env.presetn = 0;
      env.run(3);
      env.presetn = 1;
      env.run(1);
      check_all_resets("after presetn", 0, 1);
    endtask

    // -------------------------------------------------------------------------
    // regs_access
    // -------------------------------------------------------------------------
    // Readback of a stored word. Where the datasheet sets a field by the
    // build, its rule replaces the header: the BETA fields read 0 in the
    // four-state build, STATES reads the build, and both level tables keep
    // 16 bits sign-extended, with the four-state LEVEL_WIDE above entry 15
    // reading 0.
    function int unsigned readback(string name, int unsigned stored, int entry = 0);
      int          bits = tb_reg_sign_bits(name);
      int unsigned mask = tb_reg_mask(name);
      int unsigned value;
      if (name inside {"ADAPT_INIT", "LEVEL_INIT"})
        mask = WIDE_BUILD ? mask | BETA_MASK : mask & ~BETA_MASK;
      if (name inside {"LEVEL_TABLE", "LEVEL_WIDE"}) begin
        mask = 32'h0000_ffff;
        bits = 16;
        if (!WIDE_BUILD && name == "LEVEL_WIDE" && entry >= LEVEL_ENTRIES) mask = 0;
      end
      if (name == "MLSE_CTRL") mask &= ~STATES_MASK;
      value = stored & mask;
      if (bits > 0 && value[bits-1]) value |= ~((32'd1 << bits) - 1);
      if (name == "MLSE_CTRL") value |= BUILD_STATES << STATES_LSB;
      return value;
    endfunction

    // Reset of an entry, with the values of the datasheet where they depend
    // on the build
    function int unsigned reset_value(string name, int entry);
      int unsigned value = tb_reg_reset(name, entry);
      if (name == "MLSE_CTRL") value = readback(name, value);
      if (name == "LEVEL_TABLE") value = reset_entry(entry);
      if (name == "LEVEL_WIDE") value = WIDE_BUILD || entry < LEVEL_ENTRIES ? reset_wide(entry) : 0;
      return value;
    endfunction

    // presetn value of LEVEL_WIDE entry i, which in the four-state build is
    // LEVEL_TABLE entry i
    function int reset_wide(int index);
      return WIDE_BUILD ? reset_entry(index) : 4096 * level_of(index >> 2);
    endfunction

    // The other address of a level table entry, or the address itself
    function int alias_of(int addr);
      if (addr >= tb_regs::LEVEL_TABLE && addr < tb_regs::LEVEL_TABLE + 4 * LEVEL_ENTRIES)
        return ADDR_LEVEL_WIDE + addr - tb_regs::LEVEL_TABLE;
      if (addr >= ADDR_LEVEL_WIDE && addr < ADDR_LEVEL_WIDE + 4 * LEVEL_ENTRIES)
        return tb_regs::LEVEL_TABLE + addr - ADDR_LEVEL_WIDE;
      return addr;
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
      int unsigned contents[int];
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
          stored = contents.exists(addr) ? contents[addr] : reset_value(name, e);
          repeat (3) begin
            int unsigned value = tb_rand_u32();
            bit [3:0]    strb = 4'(tb_rand_u32());
            if (name == "CTRL") value &= ~COEF_OWNER;
            if (name == "SEQ_CTRL") value &= ~seq_ctrl(1, 0);
            if (name == "LEVEL_CTRL") value |= LEVEL_FREEZE;
            env.write_check(addr, value, 0, name, strb);
            stored = byte_merge(stored, value, strb);
            env.read_check(addr, readback(name, stored, e), $sformatf("%s[%0d] strobes %04b",
                                                                      name, e, strb));
          end

          // A write reaches the other address of a level table entry too
          if (alias_of(addr) != addr) contents[alias_of(addr)] = stored;
        end
      end

      // RO: error and no change; WO: reads 0. The MLSE counters settle once
      // the vectors in flight have left.
      env.write(tb_regs::CTRL, 0);
      env.write(tb_regs::MLSE_CTRL, 0);
      env.run(LANE_LATENCY + 4);
      for (int i = 0; i < tb_reg_count(); i++) begin
        string name = tb_reg_name(i);
        int    addr = tb_reg_addr(name);
        int    access = tb_reg_access(name);
        if (access == ACC_RO) begin
          env.read(addr, prior);
          env.write_check(addr, ~prior, 1, {"RO write ", name});
          if (!(name inside {"STATUS", "OUT_STATUS", "CAL_STATUS", "CAL_SATURATED", "CAL_UPDATES",
                             "CAL_VALUE"}))
            env.read_check(addr, prior, {"RO unchanged ", name});
        end
        if (access == ACC_WO) env.read_check(addr, 0, {"WO reads 0 ", name});
      end

      // No strobe: no error, no change
      env.read(tb_regs::PI_MANUAL, prior);
      env.write_check(tb_regs::PI_MANUAL, ~prior, 0, "no strobe", 4'b0000);
      env.read_check(tb_regs::PI_MANUAL, prior, "no strobe leaves PI_MANUAL");
      env.write_check(tb_regs::COEF_CMD, COMMIT, 0, "commit without strobe", 4'b1110);

      // Unmapped holes
      unmapped = '{'h01c, 'h028, 'h02c, 'h05c, 'h064, 'h068, 'h06c, 'h08c, 'h0fc, 'hc00, 'hffc,
                   'h414, 'h4fc, 'h510, 'h5fc, 'h634, 'h6fc};
      repeat (10) unmapped.push_back(tb_rand_range('h08c, 'h0fc) & ~3);
      repeat (20) begin
        int addr = tb_rand_range('h400, 'hffc) & ~3;
        if (!tb_reg_mapped(addr) && !loop_mapped(addr) && !unit_range_mapped(addr))
          unmapped.push_back(addr);
      end
      foreach (unmapped[i]) begin
        env.write_check(unmapped[i], tb_rand_u32(), 1, $sformatf("unmapped 0x%03h", unmapped[i]));
        env.read_check(unmapped[i], 0, $sformatf("unmapped 0x%03h", unmapped[i]), 32'hffff_ffff,
                       1);
      end

      check_mlse_range();
      check_unit_ranges();
      check_level_strobes();
      check_path_writable();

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
      if (WIDE_BUILD) mlse_mode_init(scale);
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
      if (WIDE_BUILD) need_mlse_vectors(100);
    endtask

    // -------------------------------------------------------------------------
    // reset_regs
    // -------------------------------------------------------------------------
    task t_reset_regs();
      int unsigned data;
      bring_up_ideal();
      if (WIDE_BUILD) mlse_mode_init(scale);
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
      if (WIDE_BUILD) begin
        mlse_mode_init(scale);
        env.run(LANE_LATENCY + 100);
        need_mlse_vectors(200);
      end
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

      // Adaptation ownership refuses host shadow writes and commits. The
      // engine is frozen, since it would write the shadow and commit itself.
      env.write(ADDR_ADAPT_CTRL, RESET_ADAPT_CTRL | adapt_ctrl(1, 0, 0, 0, 0));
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
      env.read_check(tb_regs::PRESET_CURSOR, tb_preset_reset_value(0, TAPS),
                     "no publish from a refused write");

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

    // -------------------------------------------------------------------------
    // ber_p0, ber_p1, ber_p2
    // -------------------------------------------------------------------------
    task t_ber(int profile);
      tb_ber_test ber = new(env);
      ber.run(profile);
    endtask

    // -------------------------------------------------------------------------
    // Loop tests
    // -------------------------------------------------------------------------
    task t_ber_loops(int profile);
      tb_loops_ber ber = new(env);
      ber.run_loops(profile);
    endtask

    task t_loops();
      tb_loops loops = new(env);
      loops.run(test);
    endtask

    task t_slip();
      tb_slip slip = new(env);
      slip.run_slip(test);
    endtask

    task t_presets();
      tb_presets presets = new(env);
      presets.run_presets(test);
    endtask

    task t_cal();
      tb_cal cal = new(env);
      cal.run(test);
    endtask

    task t_mon();
      tb_mon mon = new(env);
      mon.run(test);
    endtask

    // -------------------------------------------------------------------------
    // Register checks of the MLSE and level range
    // -------------------------------------------------------------------------
    function bit mlse_range_mapped(int addr);
      if (addr inside {'h700, 'h704, 'h708, 'h70c, 'h710, 'h740, 'h744, 'h748}) return 1;
      return addr >= 'h780 && addr < 'h780 + 4 * LEVEL_ENTRIES;
    endfunction

    task check_mlse_range();
      int holes = 0;
      for (int addr = 'h700; addr < 'h800; addr += 4) begin
        if (tb_reg_mapped(addr) != mlse_range_mapped(addr))
          tb_log::error($sformatf("0x%03h mapped %0d in the header table, datasheet %0d", addr,
                                  tb_reg_mapped(addr), mlse_range_mapped(addr)));
        if (mlse_range_mapped(addr)) continue;
        env.write_check(addr, tb_rand_u32(), 1, $sformatf("hole 0x%03h", addr));
        env.read_check(addr, 0, $sformatf("hole 0x%03h", addr), 32'hffff_ffff, 1);
        holes++;
      end
      tb_log::info($sformatf("%0d holes of the 0x700 range complete with PSLVERR", holes));
    endtask

    // Calibration, monitor and LEVEL_WIDE ranges, from the register map of
    // the datasheet. LEVEL_WIDE is mapped in both builds.
    function bit unit_range_mapped(int addr);
      if (addr inside {['h800 : 'h810], ['h880 : 'h97c]}) return 1;
      if (addr inside {[ADDR_LEVEL_WIDE : ADDR_LEVEL_WIDE + 4 * WIDE_ENTRIES - 4]}) return 1;
      return addr inside {['ha00 : 'ha14], 'ha20, ['ha40 : 'ha4c], ['ha58 : 'ha74]};
    endfunction

    task check_unit_ranges();
      int          holes = 0;
      int unsigned prior;
      for (int addr = 'h800; addr < 'hc00; addr += 4) begin
        if (tb_reg_mapped(addr) != unit_range_mapped(addr))
          tb_log::error($sformatf("0x%03h mapped %0d in the header table, datasheet %0d", addr,
                                  tb_reg_mapped(addr), unit_range_mapped(addr)));
        if (unit_range_mapped(addr)) continue;
        env.write_check(addr, tb_rand_u32(), 1, $sformatf("hole 0x%03h", addr));
        env.read_check(addr, 0, $sformatf("hole 0x%03h", addr), 32'hffff_ffff, 1);
        holes++;
      end
      tb_log::info($sformatf("%0d holes of the 0x800 to 0xBFC ranges complete with PSLVERR",
                             holes));

      // A write without strobes to a read-only register completes cleanly
      env.read(tb_regs::CAL_UPDATES, prior);
      env.write_check(tb_regs::CAL_UPDATES, ~prior, 0, "CAL_UPDATES without strobe", 4'b0000);
      env.write_check(tb_regs::CAL_VALUE + 4 * tb_rand_range(0, SLICES - 1), 0, 0,
                      "CAL_VALUE without strobe", 4'b0000);
    endtask

    // Only bytes 0 and 1 of an entry hold state
    task check_level_strobes();
      bit [3:0]    strobes[$] = '{4'b0001, 4'b0010, 4'b0011, 4'b0100, 4'b1000, 4'b1100, 4'b0000,
                                  4'b1111, 4'b0110, 4'b1001};
      int          index = tb_rand_range(0, LEVEL_ENTRIES - 1);
      int unsigned stored;
      env.read(tb_regs::LEVEL_TABLE + 4 * index, stored);
      foreach (strobes[i]) begin
        int unsigned value = tb_rand_u32() | 32'h0000_8080;
        if (i % 2) value &= ~32'h0000_8000;
        env.write_check(tb_regs::LEVEL_TABLE + 4 * index, value, 0, "LEVEL_TABLE strobes",
                        strobes[i]);
        stored = sext16(byte_merge(stored, value, strobes[i] & 4'b0011));
        env.read_check(tb_regs::LEVEL_TABLE + 4 * index, stored,
                       $sformatf("LEVEL_TABLE[%0d] strobes %04b", index, strobes[i]));
      end
    endtask

    // STATUS.PATH_MLSE is left to the model
    task check_path_writable();
      int unsigned status;
      set_dp_ctrl(PATH_MLSE);
      env.read_check(tb_regs::DP_CTRL, PATH_MLSE, "PATH_MLSE written");
      apply();
      env.run(4);
      env.read(tb_regs::STATUS, status);
      set_dp_ctrl(0);
      env.read_check(tb_regs::DP_CTRL, 0, "PATH_MLSE cleared");
      apply();
    endtask

    // -------------------------------------------------------------------------
    // Level table arithmetic
    // -------------------------------------------------------------------------
    function int level_of(int symbol);
      return 2 * symbol - 3;
    endfunction

    function int saturate(longint value, int bits);
      longint top = (longint'(1) << (bits - 1)) - 1;
      if (value > top) return int'(top);
      if (value < -top - 1) return int'(-top - 1);
      return int'(value);
    endfunction

    function int unsigned sext16(int unsigned value);
      return int'($signed(value[15:0]));
    endfunction

    // Entry 16a + 4a' + a'' of the eight-state table, 4a + a' otherwise
    function int init_entry(int level_scale, int alpha, int index, int beta = 0);
      longint sum;
      if (WIDE_BUILD)
        sum = longint'(level_scale) * (256 * level_of(index >> 4) +
                                       alpha * level_of((index >> 2) & 3) +
                                       beta * level_of(index & 3));
      else
        sum = longint'(level_scale) * (256 * level_of(index >> 2) + alpha * level_of(index & 3));
      return saturate((sum + 2) >>> 2, LEVEL_ACC_W);
    endfunction

    // presetn value of an entry of the build's table
    function int reset_entry(int index);
      return 4096 * level_of(index >> (WIDE_BUILD ? 4 : 2));
    endfunction

    function int rounded_level(int entry);
      return saturate((longint'(entry) + 32) >>> LEVEL_FRAC, Y_W);
    endfunction

    // -------------------------------------------------------------------------
    // MLSE controls and the path each vector takes
    // -------------------------------------------------------------------------
    longint path_from[$];
    bit     path_value[$];
    longint enable_from[$];
    bit     enable_value[$];
    longint enable_cycle;
    longint disable_cycle;
    longint reset_from[$];
    longint reset_to[$];

    task set_mlse(bit on);
      env.write(tb_regs::MLSE_CTRL, on ? MLSE_ENABLE : 0);
      enable_from.push_back(env.apb.access_cycle + 1);
      enable_value.push_back(on);
      if (on) enable_cycle = env.apb.access_cycle;
      else disable_cycle = env.apb.access_cycle;
    endtask

    task set_path(bit on);
      set_dp_ctrl(on ? (dp_ctrl | PATH_MLSE) : (dp_ctrl & ~PATH_MLSE));
      apply();
    endtask

    task mlse_config(int margin, int shift);
      env.write(tb_regs::MLSE_CFG, tb_regs::field("MLSE_CFG.MARGIN", margin) |
                tb_regs::field("MLSE_CFG.SHIFT", shift));
      apply();
    endtask

    task level_ctrl(bit freeze, int step);
      env.write(tb_regs::LEVEL_CTRL, (freeze ? LEVEL_FREEZE : 0) |
                tb_regs::field("LEVEL_CTRL.STEP", step));
    endtask

    task level_init(int level_scale, int alpha, int beta = 0);
      env.write(tb_regs::LEVEL_INIT, tb_regs::field("LEVEL_INIT.SCALE", level_scale) |
                tb_regs::field("LEVEL_INIT.ALPHA", alpha) | put(BETA_LSB, 8, beta));
      env.write(tb_regs::LEVEL_CMD, LEVEL_INIT_CMD);
    endtask

    task write_table(int entry[TABLE_ENTRIES]);
      for (int i = 0; i < TABLE_ENTRIES; i++) env.write(tb_regs::table_entry(i), entry[i] & 'hffff);
    endtask

    task check_table(int entry[TABLE_ENTRIES], string what);
      for (int i = 0; i < TABLE_ENTRIES; i++)
        env.read_check(tb_regs::table_entry(i), entry[i], $sformatf("%s, entry %0d", what, i));
    endtask

    function bit value_at(longint cycle, longint from[$], bit value[$]);
      bit result = 0;
      foreach (from[i]) if (from[i] <= cycle) result = value[i];
      return result;
    endfunction

    // Path of vector v from the datasheet rule: PATH_MLSE applied to it, the
    // MLSE enabled in cycles v + 8 to v + 10 and rst_n high from v - 1 to
    // v + 58
    function bit expected_path(longint vector);
      foreach (reset_from[i])
        if (reset_from[i] <= vector + 58 && reset_to[i] > vector - 1) return 0;
      for (int c = 8; c <= 10; c++)
        if (!value_at(vector + c, enable_from, enable_value)) return 0;
      return value_at(vector, path_from, path_value);
    endfunction

    longint path_beats[2];
    longint path_changes;
    longint single_runs;
    int     path_run;
    bit     path_last;

    // Path bit of every collected beat against the rule
    function void check_paths();
      while (env.beats.size() > 0) begin
        tb_beat_t beat = env.beats.pop_front();
        longint   vector = env.beat_vectors.pop_front();
        bit       path = beat.tuser[LANES+TUSER_PATH];
        if (path !== expected_path(vector))
          tb_log::error($sformatf("beat of vector %0d has path %0b, expected %0b", vector, path,
                                  expected_path(vector)));
        path_beats[path]++;
        if (path_beats[0] + path_beats[1] > 1 && path != path_last) begin
          path_changes++;
          if (path_run == 1) single_runs++;
          path_run = 0;
        end
        path_run++;
        path_last = path;
      end
    endfunction

    task run_paths(longint cycles);
      repeat (cycles) begin
        env.step();
        check_paths();
      end
    endtask

    // Write whose access phase falls in the given cycle
    task write_at(longint access, int addr, int unsigned data);
      env.wait_apb();
      if (env.cycle >= access) tb_log::error($sformatf("cycle %0d already passed", access));
      while (env.cycle < access - 1) begin
        env.step();
        check_paths();
      end
      env.apb.start(1, addr, data, 4'hf);
      env.wait_apb();
      check_paths();
      if (env.apb.access_cycle != access)
        tb_log::error($sformatf("write to 0x%03h in cycle %0d, planned %0d", addr,
                                env.apb.access_cycle, access));
    endtask

    task check_mlse_counters(string what);
      int unsigned merges;
      int unsigned count;
      env.read(tb_regs::MLSE_VECTORS, count);
      env.read(tb_regs::MLSE_MERGES, merges);
      tb_log::figure($sformatf("%s: MLSE_VECTORS %0d, MLSE_MERGES %0d (model %0d, %0d)", what,
                               count, merges, tb_bt_mlse_vectors(), tb_bt_mlse_merges()));
      if (count != tb_bt_mlse_vectors() || merges != tb_bt_mlse_merges())
        tb_log::error("MLSE counters differ from the model");
    endtask

    function void need_mlse_vectors(longint minimum);
      if (env.sb.vectors_mlse < minimum)
        tb_log::error($sformatf("only %0d vectors compared at mlse_out", env.sb.vectors_mlse));
    endfunction

    // -------------------------------------------------------------------------
    // Level table measured on the channel
    // -------------------------------------------------------------------------
    // Slicer decisions of a vector are used only when they equal the
    // transmitted symbols, so every sample is filed under its sent pair.
    function bit sent_exactly(longint vector, bit [SYM_BITS-1:0] sym);
      bit [TDATA_W-1:0] bits;
      if (!env.adc.chan_vector.exists(vector)) return 0;
      for (int p = 0; p < LANES; p++) bits[2*p+:2] = sym[2*p+:2] ^ (sym[2*p+1] ? 2'b01 : 2'b00);
      return tb_chan_bit_errors(env.adc.chan_vector[vector] * LANES +
                                env.adc.symbol_offset[vector] + env.sb.data_delta, bits) == 0;
    endfunction

    task measure_levels(longint cycles, output int entry[TABLE_ENTRIES]);
      longint sum[LEVEL_ENTRIES];
      longint hits[LEVEL_ENTRIES];
      longint used;
      longint refused;
      bit     have_last;
      int     last;
      if (!env.sb.data_aligned) tb_log::error("levels measured before the data was aligned");
      foreach (sum[i]) begin
        sum[i]  = 0;
        hits[i] = 0;
      end
      repeat (cycles) begin
        env.step();
        if (!vif.early_valid || !sent_exactly(env.cycle - 1 - 10, vif.early_sym)) begin
          have_last = 0;
          refused++;
          continue;
        end
        for (int p = 0; p < LANES; p++) begin
          int a = vif.early_sym[p];
          if (p == 0 && !have_last) continue;
          sum[4*a+(p ? vif.early_sym[p-1] : last)] += $signed(vif.early_y[p]);
          hits[4*a+(p ? vif.early_sym[p-1] : last)]++;
        end
        last      = vif.early_sym[LANES-1];
        have_last = 1;
        used++;
      end
      for (int i = 0; i < LEVEL_ENTRIES; i++)
        entry[i] = hits[i] ? saturate(longint'((64.0 * sum[i]) / hits[i]), LEVEL_ACC_W) :
                             init_entry(scale, 0, i);
      tb_log::info($sformatf("levels measured on %0d vectors (%0d left out): T = %0d %0d %0d %0d / %0d %0d %0d %0d / %0d %0d %0d %0d / %0d %0d %0d %0d",
                             used, refused, rounded_level(entry[0]), rounded_level(entry[1]),
                             rounded_level(entry[2]), rounded_level(entry[3]),
                             rounded_level(entry[4]), rounded_level(entry[5]),
                             rounded_level(entry[6]), rounded_level(entry[7]),
                             rounded_level(entry[8]), rounded_level(entry[9]),
                             rounded_level(entry[10]), rounded_level(entry[11]),
                             rounded_level(entry[12]), rounded_level(entry[13]),
                             rounded_level(entry[14]), rounded_level(entry[15])));
      if (used < cycles / 2) tb_log::error("too few clean vectors to measure the levels");
    endtask

    // The MLSE runs a full lane latency before the path moves to it
    task mlse_mode(int entry[TABLE_ENTRIES]);
      write_table(entry);
      check_table(entry, "table loaded");
      set_mlse(1);
      env.run(LANE_LATENCY);
      set_path(1);
    endtask

    task mlse_mode_init(int level_scale, int alpha = 0, int beta = 0);
      int entry[TABLE_ENTRIES];
      level_init(level_scale, alpha, beta);
      foreach (entry[i]) entry[i] = init_entry(level_scale, alpha, i, beta);
      check_table(entry, "INIT table");
      set_mlse(1);
      env.run(LANE_LATENCY);
      set_path(1);
    endtask

    // -------------------------------------------------------------------------
    // bitexact_mlse_p0, bitexact_mlse_p1, bitexact_mlse_p2
    // -------------------------------------------------------------------------
    // The eight-state build loads the two-tap design of the profile's point,
    // which the slicer cannot decide, so its data check starts once the
    // path has moved to the MLSE.
    task load_design2(int profile, output int entry[TABLE_ENTRIES]);
      tb_ber_test  reader = new(env);
      real         snr;
      int          alpha;
      int          beta;
      int unsigned init;
      if (!reader.read_point(profile, snr)) return;
      if (tb_chan_design_target2(8, reader.alpha, reader.beta) != 0)
        tb_log::error("two-tap design failed");
      for (int k = 0; k < TAPS; k++) coef_b[k] = tb_chan_design2_coef(k);
      foreach (entry[i]) entry[i] = tb_chan_design2_entry(i);
      alpha = int'($floor(256.0 * reader.alpha + 0.5));
      beta  = int'($floor(256.0 * reader.beta + 0.5));
      init  = tb_regs::field("ADAPT_INIT.SCALE", tb_chan_design2_scale()) |
          tb_regs::field("ADAPT_INIT.ALPHA", alpha) | put(BETA_LSB, 8, beta);
      load_shadow(coef_b, 8);
      commit();
      env.write(ADDR_ADAPT_INIT, init);
      env.write(tb_regs::LEVEL_INIT, init);
      tb_log::info($sformatf("two-tap design at alpha %0d/256 and beta %0d/256, level scale %0d",
                             alpha, beta, tb_chan_design2_scale()));
    endtask

    task t_bitexact_mlse(int profile);
      int          entry[TABLE_ENTRIES];
      int unsigned errors;
      int unsigned beats;
      int unsigned count;
      longint      expected;
      real         limit = 1.0e-5;

      bring_up(profile, 8);
      env.run(100);
      env.sb.check_data = 1;
      env.run(200);
      if (WIDE_BUILD) begin
        load_design2(profile, entry);
        mlse_mode(entry);
        env.sb.check_data = 0;
        env.collect       = 1;
        run_paths(LANE_LATENCY + 8);
        env.sb.restart_data();
        env.sb.check_data = 1;
        env.write(tb_regs::PRBS_CTRL, 1);
      end else begin
        measure_levels(length(3000) / 10, entry);
        mlse_mode(entry);
      end

      env.collect = 1;
      run_paths(length(3000));

      // The slicer cannot decide the two-tap output once the MLSE stops
      if (WIDE_BUILD) begin
        env.sb.check_data = 0;
        report_prbs(errors, beats);
      end
      set_mlse(0);
      run_paths(LANE_LATENCY + 8);
      env.collect = 0;

      if (!WIDE_BUILD) report_prbs(errors, beats);
      report_data({tb_chan_name(profile), " in MLSE mode"});
      tb_log::figure($sformatf("beats by path: slicer %0d, MLSE %0d", path_beats[0],
                               path_beats[1]));
      check_mlse_counters(tb_chan_name(profile));
      expected = disable_cycle - enable_cycle - 2;
      env.read(tb_regs::MLSE_VECTORS, count);
      if (count != expected)
        tb_log::error($sformatf("MLSE_VECTORS %0d, expected %0d for an enable in cycle %0d and a disable in cycle %0d",
                                count, expected, enable_cycle, disable_cycle));
      if (path_beats[1] < length(3000) - 100) tb_log::error("too few beats took the MLSE path");
      if (env.sb.ber() > limit)
        tb_log::error($sformatf("BER %.3e above %.1e", env.sb.ber(), limit));
      if (env.sb.data_delta != 0)
        tb_log::error($sformatf("decoded symbols sit %0d positions off the transmitted ones",
                                env.sb.data_delta));
      if (beats == 0) tb_log::error("PRBS checker counted no vector");
`ifndef DM_NETLIST
      need_mlse_vectors(length(3000));
`endif
    endtask

    // -------------------------------------------------------------------------
    // mlse_viterbi
    // -------------------------------------------------------------------------
    // The table stays frozen, so every block that is not an overlap-deficit
    // event must decide as the full-length run does. The FFE is turned to a
    // duobinary target (y = L(a + a')), because on a 1 + 0D target every
    // state picks the same predecessor and no block ever fails to merge.
    // +SHIFT below 3 lets distant candidates reach the 2047 cap of the branch
    // metric.
    task t_mlse_viterbi();
      int          entry[TABLE_ENTRIES];
      int          shift = 3;
      int unsigned merges;
      longint      blocks;
      longint      deficits;
      longint      merge_events;
      longint      mismatched;
      longint      pushed;

      void'($value$plusargs("SHIFT=%d", shift));
      if (shift < 0 || shift > 7) tb_log::error($sformatf("SHIFT %0d outside 0 to 7", shift));
      bring_up(1, 8, tb_chan_snr_ber1e4(1));
      coef_b[0] = coef_a[0];
      for (int k = 1; k < TAPS; k++) coef_b[k] = coef_a[k] + coef_a[k-1];
      foreach (coef_b[k])
        if (coef_b[k] > 511 || coef_b[k] < -512) tb_log::error("duobinary tap out of range");
      load_shadow(coef_b, cursor_a);
      commit();
      mlse_config(64, shift);
      mlse_mode_init(scale, 255);
      foreach (entry[i]) entry[i] = init_entry(scale, 255, i);
      env.run(LANE_LATENCY + 4);

      tb_viterbi_reset(shift);
      foreach (entry[i]) tb_viterbi_table(i, rounded_level(entry[i]));
      repeat (length(3000)) begin
        env.step();
        if (vif.late_valid) begin
          tb_viterbi_push(env.cycle - 1 - 60, vif.late_y, vif.late_sym, int'(vif.late_mlse));
          pushed++;
        end
      end
      set_mlse(0);
      env.run(LANE_LATENCY + 4);

      if (tb_viterbi_finish(blocks, deficits, merge_events, mismatched) != 0)
        tb_log::error("full-length Viterbi check reported a failure");
      env.read(tb_regs::MLSE_MERGES, merges);
      tb_log::figure($sformatf("full-length Viterbi at SHIFT %0d over %0d late-tap vectors: %0d blocks compared, %0d overlap-deficit events, %0d merge events, %0d mismatched blocks",
                               shift, pushed, blocks, deficits, merge_events, mismatched));
      tb_log::figure($sformatf("MLSE_MERGES %0d, model %0d, over %0d vectors", merges,
                               tb_bt_mlse_merges(), tb_bt_mlse_vectors()));
      if (mismatched != 0) tb_log::error($sformatf("%0d blocks differ from the full-length run",
                                                   mismatched));
      if (merges != tb_bt_mlse_merges()) tb_log::error("MLSE_MERGES differs from the model");
      if (blocks < (length(3000) - 10) * (LANES / MLSE_BLOCK))
        tb_log::error("too few blocks compared");
      if (merge_events == 0 || deficits == 0)
        tb_log::error("no merge or overlap-deficit event, the channel is too clean for the check");
      need_mlse_vectors(length(3000));
    endtask

    // -------------------------------------------------------------------------
    // path_switch
    // -------------------------------------------------------------------------
    task t_path_switch();
      longint start;
      longint first_vector;
      longint count;
      longint access;

      bring_up_ideal();
      mlse_mode_init(scale);
      env.run(80);
      env.collect    = 1;
      env.watch_flow = 1;
      start          = env.cycle;
      first_vector   = env.tracker.last_vector;

      // Random toggles, back to back or spaced, with the MLSE on
      repeat (40) begin
        set_path(!(dp_ctrl & PATH_MLSE));
        run_paths(tb_rand_chance(40) ? 0 : tb_rand_range(1, 30));
      end

      // With the MLSE off the slicer decides whatever PATH_MLSE says
      set_mlse(0);
      repeat (10) begin
        set_path(!(dp_ctrl & PATH_MLSE));
        run_paths(tb_rand_range(0, 20));
      end

      // One vector alone on the MLSE: the path leaves from vector t + 2 of the
      // apply in cycle t and the enable in cycle t + 8 reaches vector t + 1
      for (int i = 0; i < 4; i++) begin
        set_mlse(0);
        set_path(1);
        run_paths(LANE_LATENCY);
        set_dp_ctrl(dp_ctrl & ~PATH_MLSE);
        apply();
        access = env.apb.access_cycle + 8;
        write_at(access, tb_regs::MLSE_CTRL, MLSE_ENABLE);
        enable_from.push_back(access + 1);
        enable_value.push_back(1);
        run_paths(LANE_LATENCY + tb_rand_range(0, 20));

        // The same from the other side: the disable in cycle t + 12 ends the
        // MLSE at vector t + 2 of the apply in cycle t
        set_dp_ctrl(dp_ctrl | PATH_MLSE);
        apply();
        access = env.apb.access_cycle + 12;
        write_at(access, tb_regs::MLSE_CTRL, 0);
        enable_from.push_back(access + 1);
        enable_value.push_back(0);
        run_paths(tb_rand_range(20, 40));
      end

      // Enable toggles under PATH_MLSE
      set_path(1);
      repeat (12) begin
        set_mlse(!enable_value[$]);
        run_paths(tb_rand_range(0, 25));
      end
      set_mlse(1);
      run_paths(length(1000));
      env.watch_flow = 0;
      count = env.tracker.last_vector - first_vector;
      run_paths(LANE_LATENCY + 4);
      env.collect = 0;

      tb_log::figure($sformatf("path switch: %0d beats in %0d cycles, %0d on the slicer and %0d on the MLSE, %0d path changes, %0d single-vector runs",
                               env.flow_beats, env.flow_cycles, path_beats[0], path_beats[1],
                               path_changes, single_runs));
      if (env.flow_beats != env.flow_cycles)
        tb_log::error($sformatf("%0d beats in %0d cycles", env.flow_beats, env.flow_cycles));
      if (env.tracker.holes != 0)
        tb_log::error($sformatf("%0d vectors missing from the stream", env.tracker.holes));
      if (count != env.flow_beats)
        tb_log::error($sformatf("vectors advanced by %0d over %0d beats", count, env.flow_beats));
      if (path_changes < 60) tb_log::error("too few path changes");
      if (single_runs < 4) tb_log::error("no single-vector run on one path");
      need_mlse_vectors(500);
    endtask

    // -------------------------------------------------------------------------
    // level_write
    // -------------------------------------------------------------------------
    // The late-tap symbols of the coming cycle are known a cycle ahead, from
    // the MLSE output or from the early tap 50 cycles back.
    function bit [SYM_BITS-1:0] late_ahead(longint cycle, output bit known);
      longint vector = cycle - 60;
      known = 0;
      if (expected_path(vector)) begin
        if (!env.mlse_sym.exists(cycle - 1)) return '0;
        known = 1;
        return env.mlse_sym[cycle-1];
      end
      if (!env.early_sym.exists(cycle - 50)) return '0;
      known = 1;
      return env.early_sym[cycle-50];
    endfunction

    function int entry_at(bit [SYM_BITS-1:0] sym, int p);
      if (WIDE_BUILD) return 16 * sym[2*p+:2] + 4 * sym[2*(p-1)+:2] + sym[2*(p-2)+:2];
      return 4 * sym[2*p+:2] + sym[2*(p-1)+:2];
    endfunction

    // Learning position c cycles after one at position p
    function int position_after(int p, longint c);
      return int'((p + c - LEVEL_FIRST) % (LANES - LEVEL_FIRST)) + LEVEL_FIRST;
    endfunction

    longint collisions;
    longint collisions_checked;

    // Each learning update against the model's table, which also confirms
    // the position count the collisions rely on
    task check_learning(int cycles, int step);
      int previous[TABLE_ENTRIES];
      int after[TABLE_ENTRIES];
      int moved;
      env.wait_apb();
      env.step();
      foreach (after[i]) after[i] = tb_bt_level_entry(i);
      repeat (cycles) begin
        longint c;
        int     index;
        previous = after;
        env.step();
        foreach (after[i]) after[i] = tb_bt_level_entry(i);
        c = env.cycle - 2;
        if (!env.late_sym.exists(c) || !env.level_used.exists(c)) continue;
        index = entry_at(env.late_sym[c], env.level_used[c]);
        moved = 0;
        foreach (after[i])
          if (after[i] != previous[i]) begin
            moved++;
            if (i != index || (after[i] - previous[i] != 1 << step && previous[i] - after[i] != 1 << step
                               && after[i] != 32767 && after[i] != -32768))
              tb_log::error($sformatf("learning in cycle %0d moved entry %0d from %0d to %0d, expected entry %0d by %0d",
                                      c, i, previous[i], after[i], index, 1 << step));
          end
        if (moved > 1) tb_log::error($sformatf("learning in cycle %0d moved %0d entries", c, moved));
        learning_checked++;
      end
    endtask

    longint learning_checked;

    // Host write at the edge of the learning update of the same entry
    task collide(int step);
      bit               known;
      bit [SYM_BITS-1:0] sym;
      int               position;
      int               index;
      int               value;
      longint           cycle;
      bit               touched;

      env.wait_apb();
      cycle    = env.cycle;
      sym      = late_ahead(cycle, known);
      position = env.level_position;
      if (!known) begin
        env.step();
        return;
      end
      index = entry_at(sym, position);
      value = tb_rand_range(-20000, 20000);
      env.apb.start(1, tb_regs::table_entry(index), value & 'hffff, 4'hf);
      env.step();
      if (!vif.late_valid || vif.late_sym !== sym) begin
        tb_log::error($sformatf("late tap of cycle %0d not as foreseen", cycle));
        env.wait_apb();
        return;
      end
      env.wait_apb();
      if (env.apb.access_cycle != cycle + 1) tb_log::error("collision write out of step");

      // Learning stops from the cycle after the LEVEL_CTRL access
      level_ctrl(1, step);
      collisions++;
      touched = 0;
      for (longint c = cycle + 1; c <= env.apb.access_cycle; c++) begin
        int p = position_after(position, c - cycle);
        if (!env.late_sym.exists(c) || entry_at(env.late_sym[c], p) == index) touched = 1;
      end
      if (!touched) begin
        collisions_checked++;
        env.read_check(tb_regs::table_entry(index), value,
                       $sformatf("write meeting a learning update of entry %0d", index));
      end
      level_ctrl(0, step);
    endtask

    // The eight-state build also writes its low entries through LEVEL_TABLE
    // and loads INIT with a beta
    function int table_address(int index);
      if (WIDE_BUILD && index < LEVEL_ENTRIES && tb_rand_chance(50))
        return tb_regs::LEVEL_TABLE + 4 * index;
      return tb_regs::table_entry(index);
    endfunction

    task t_level_write();
      int entry[TABLE_ENTRIES];
      int steps[$] = '{2, 0, 5, 7, 3};
      int index;
      int value;
      int beta;
      int unsigned stored;
      bit [3:0] strb;

      bring_up(0, 8);
      env.record = 1;
      env.run(100);
      mlse_mode_init(scale);
      env.collect = 1;
      run_paths(100);

      // Learning on, a table that starts off the channel levels
      level_init(scale - 6, 20);
      foreach (steps[s]) begin
        level_ctrl(0, steps[s]);
        run_paths(tb_rand_range(40, 120));
        repeat (6) begin
          index = tb_rand_range(0, TABLE_ENTRIES - 1);
          env.write(table_address(index), tb_rand_u32(), 4'(tb_rand_u32()));
          run_paths(tb_rand_range(0, 10));
        end
        check_learning(40, steps[s]);
        repeat (4) collide(steps[s]);

        // INIT, then a table write in the next transfer
        env.write(tb_regs::LEVEL_INIT, tb_regs::field("LEVEL_INIT.SCALE", scale + 3 * s) |
                  tb_regs::field("LEVEL_INIT.ALPHA", 40 * s) |
                  (WIDE_BUILD ? put(BETA_LSB, 8, 12 * s - 20) : 0));
        env.write(tb_regs::LEVEL_CMD, LEVEL_INIT_CMD);
        env.write(table_address(tb_rand_range(0, TABLE_ENTRIES - 1)), tb_rand_u32());
        run_paths(tb_rand_range(50, 150));
        check_paths();
      end
      tb_log::figure($sformatf("level_write: %0d writes met a learning update, %0d checked by readback",
                               collisions, collisions_checked));
      if (collisions < 10) tb_log::error("too few writes met a learning update");
      if (collisions_checked == 0) tb_log::error("no collision could be checked by readback");
      if (learning_checked < 150) tb_log::error("too few learning updates checked");

      // Learning off: INIT values, saturation and a write in the next transfer
      level_ctrl(1, 2);
      foreach (steps[s]) begin
        int level_scale = s == 0 ? 511 : tb_rand_range(20, 300);
        int alpha = s == 0 ? 255 : tb_rand_range(0, 255);
        beta  = !WIDE_BUILD ? 0 : s == 0 ? 127 : s == 1 ? -128 : tb_rand_range(-128, 127);
        index = tb_rand_range(0, TABLE_ENTRIES - 1);
        value = tb_rand_u32();
        strb  = s % 2 ? 4'b1111 : 4'b0010;
        level_init(level_scale, alpha, beta);
        env.write(table_address(index), value, strb);
        foreach (entry[i]) entry[i] = init_entry(level_scale, alpha, i, beta);
        stored = sext16(byte_merge(entry[index], value, strb & 4'b0011));
        entry[index] = stored;
        check_table(entry, $sformatf("INIT with scale %0d, alpha %0d and beta %0d", level_scale,
                                     alpha, beta));
        run_paths(tb_rand_range(20, 80));
      end

      // Back to a sound table
      mlse_mode_init(scale);
      run_paths(200);
      env.collect = 0;
      check_paths();
      need_mlse_vectors(500);
    endtask

    // -------------------------------------------------------------------------
    // precode_mlse
    // -------------------------------------------------------------------------
    // A level shift of 2 on a precoded burst breaks exactly the first decoded
    // symbol and the one after the burst, 2 bits each.
    task precode_burst_at(int position, int burst_length, string what);
      longint first;
      longint errors;
      longint vector = tb_chan_vectors() + 20;
      first = vector * LANES + tb_chan_symbol_offset() + env.sb.data_delta + position;
      tb_chan_set_burst(first, burst_length);
      errors = env.sb.data_errors;
      run_flags(LANE_LATENCY + 60);
      errors = env.sb.data_errors - errors;
      tb_log::figure($sformatf("burst of %0d at position %0d (%s): %0d bit errors", burst_length,
                               position, what, errors));
      if (errors != 4) tb_log::error($sformatf("%0d bit errors for the burst %s, expected 4",
                                               errors, what));
    endtask

    task t_precode_mlse();
      int boundary = LANES > MLSE_BLOCK ? MLSE_BLOCK * tb_rand_range(1, LANES / MLSE_BLOCK - 1) :
                                          LANES;
      bring_up(0, 8, tb_chan_snr_ber1e4(0) + 10.0, 16, 1);
      precode_from = 0;
      precode_old  = 1;
      precode_new  = 1;
      mlse_config(2000, 2);
      mlse_mode_init(scale);
      run_flags(LANE_LATENCY + 40);
      env.sb.check_data = 1;
      run_flags(200);
      if (!env.sb.data_aligned) tb_log::error("decoded data never aligned");

      if (LANES == MLSE_BLOCK) tb_log::info("at this width every block boundary is a vector boundary");
      precode_burst_at(boundary - 2, 4, "across an MLSE block boundary");
      precode_burst_at(LANES - 3, 5, "across a vector boundary");
      precode_burst_at(boundary - 1, 1, "at the last position of a block");
      run_flags(length(400));
      report_data("precoded MLSE");
      tb_log::figure($sformatf("decoder flags checked on %0d beats, %0d unreliable symbols",
                               flag_checks, unreliable));
      if (flag_checks < 400) tb_log::error("too few beats with flags checked");
      if (unreliable == 0) tb_log::error("no unreliable symbol was seen");
      if (env.sb.data_errors != 12)
        tb_log::error($sformatf("%0d bit errors in all, expected 12 from the bursts",
                                env.sb.data_errors));
      need_mlse_vectors(500);
    endtask

    // -------------------------------------------------------------------------
    // latency_mlse
    // -------------------------------------------------------------------------
    task t_latency_mlse();
      bring_up_ideal();
      mlse_mode_init(scale);
      env.run(LANE_LATENCY + 10);
      env.tracker.reset_figures();
      env.collect = 1;
      run_paths(300);
      env.collect = 0;
      tb_log::figure($sformatf("latency in MLSE mode, adc_sample to beat with tready high: %0d to %0d cycles",
                               env.tracker.latency_min, env.tracker.latency_max));
      if (env.tracker.latency_max > 64) tb_log::error("latency in MLSE mode above 64 cycles");
      if (env.tracker.latency_min != LANE_LATENCY || env.tracker.latency_max != LANE_LATENCY)
        tb_log::error("latency in MLSE mode differs from LANE_LATENCY");
      if (path_beats[1] < 290 || path_beats[0] != 0)
        tb_log::error("beats of the window did not all take the MLSE path");
    endtask

    // -------------------------------------------------------------------------
    // reset_mlse
    // -------------------------------------------------------------------------
    task lane_reset_with(int addr, bit write, int unsigned data);
      if (env.rst_n) begin
        env.rst_n = 0;
        reset_from.push_back(env.cycle);
      end
      env.run(5);
      env.apb.start(write, addr, data, 4'hf);
      env.step();
      env.rst_n = 1;
      reset_to.push_back(env.cycle);
      env.step();
      if (env.apb.done !== 1 || env.apb.access_cycle != reset_to[$])
        tb_log::error("access in the first cycle after rst_n did not complete");
      else if (env.apb.err) tb_log::error("access in the first cycle after rst_n refused");
    endtask

    task t_reset_mlse();
      int          entry[TABLE_ENTRIES];
      int unsigned count;
      int unsigned merges;
      int unsigned later;
      int          value;
      int          index;

      bring_up_ideal();
      mlse_mode_init(scale);
      foreach (entry[i]) entry[i] = init_entry(scale, 0, i);
      env.collect = 1;
      run_paths(200);

      // rst_n alone, with a counter read in the first cycle after it
      env.write(tb_regs::table_entry(6), entry[6] + 64);
      env.rst_n = 0;
      reset_from.push_back(env.cycle);
      env.run(3);
      env.write_check(tb_regs::table_entry(6), entry[6], 0, "table write during rst_n");
      env.write_check(tb_regs::MLSE_CMD, MLSE_CLEAR, 0, "counter clear during rst_n");
      env.read_check(tb_regs::MLSE_VECTORS, 0, "MLSE_VECTORS during rst_n");
      lane_reset_with(tb_regs::MLSE_VECTORS, 0, 0);
      if (env.apb.rdata != 0) tb_log::error("MLSE_VECTORS not cleared by rst_n");
      check_table(entry, "table kept through rst_n");
      env.read_check(tb_regs::MLSE_CTRL, readback("MLSE_CTRL", MLSE_ENABLE),
                     "MLSE_CTRL kept through rst_n");
      run_paths(LANE_LATENCY + 100);
      env.read(tb_regs::MLSE_VECTORS, count);
      if (count != env.apb.access_cycle - 60 - reset_to[$])
        tb_log::error($sformatf("MLSE_VECTORS %0d in cycle %0d, expected %0d after rst_n in cycle %0d",
                                count, env.apb.access_cycle, env.apb.access_cycle - 60 - reset_to[$],
                                reset_to[$]));

      // Again with a table write in the first cycle
      index = tb_rand_range(0, TABLE_ENTRIES - 1);
      value = entry[index] + tb_rand_range(-200, 200);
      lane_reset_with(tb_regs::table_entry(index), 1, value & 'hffff);
      entry[index] = value;
      check_table(entry, "table after a write in the first cycle after rst_n");
      run_paths(LANE_LATENCY + 100);
      if (env.tracker.gaps_seen < 3) tb_log::error("no gap-marked beat after rst_n");
      if (env.tracker.hole_events > 2) tb_log::error("holes in the stream after rst_n");

      // presetn alone in MLSE mode
      mlse_config(300, 5);
      level_ctrl(1, 6);
      env.write(tb_regs::LEVEL_INIT, tb_regs::field("LEVEL_INIT.SCALE", 99) |
                tb_regs::field("LEVEL_INIT.ALPHA", 77));
      env.run(40);
      env.read(tb_regs::MLSE_VECTORS, count);
      env.read(tb_regs::MLSE_MERGES, merges);
      env.collect = 0;
      env.presetn = 0;
      env.run(3);
      env.apb.start(0, tb_regs::MLSE_CTRL, 0, 0);
      env.step();
      env.presetn = 1;
      env.step();
      if (!env.apb.done || env.apb.access_cycle != env.cycle - 1)
        tb_log::error("access in the first cycle after presetn did not complete");
      else if (env.apb.rdata != readback("MLSE_CTRL", 0))
        tb_log::error("MLSE_CTRL not reset by presetn");
      env.wait_apb();
      ctrl    = 0;
      dp_ctrl = 0;
      foreach (entry[i]) entry[i] = reset_entry(i);
      check_table(entry, "table after presetn");
      env.read_check(tb_regs::MLSE_CFG, tb_reg_reset("MLSE_CFG", 0), "MLSE_CFG after presetn");
      env.read_check(tb_regs::LEVEL_CTRL, tb_reg_reset("LEVEL_CTRL", 0),
                     "LEVEL_CTRL after presetn");
      env.read_check(tb_regs::LEVEL_INIT, tb_reg_reset("LEVEL_INIT", 0),
                     "LEVEL_INIT after presetn");
      env.read_check(tb_regs::DP_CTRL, 0, "DP_CTRL after presetn");
      env.read(tb_regs::MLSE_VECTORS, later);
      if (later < count) tb_log::error("MLSE_VECTORS cleared by presetn");
      env.read(tb_regs::MLSE_MERGES, later);
      if (later < merges) tb_log::error("MLSE_MERGES cleared by presetn");
      wait_empty();

      // Back to MLSE traffic
      slicer_derived(scale, 16);
      env.run(LANE_LATENCY + 4);
      enable_all();
      mlse_mode_init(scale);
      env.run(200);
      need_mlse_vectors(300);
    endtask

    // -------------------------------------------------------------------------
    // regs_states
    // -------------------------------------------------------------------------
    // MLSE_CTRL.STATES, the BETA fields and LEVEL_WIDE by the rules of the
    // datasheet, in either build. The four-state build reads 0 from every
    // BETA field and from LEVEL_WIDE above entry 15, and ignores writes there.
    // LEVEL_TABLE and the low 16 entries of LEVEL_WIDE are one store.
    function int wide_init(int level_scale, int alpha, int beta, int index);
      if (WIDE_BUILD) return init_entry(level_scale, alpha, index, beta);
      return index < LEVEL_ENTRIES ? init_entry(level_scale, alpha, index) : 0;
    endfunction

    task check_wide(int entry[WIDE_ENTRIES], string what);
      for (int i = 0; i < WIDE_ENTRIES; i++)
        env.read_check(ADDR_LEVEL_WIDE + 4 * i, readback("LEVEL_WIDE", entry[i], i),
                       $sformatf("%s, LEVEL_WIDE[%0d]", what, i));
      for (int i = 0; i < LEVEL_ENTRIES; i++)
        env.read_check(tb_regs::LEVEL_TABLE + 4 * i, readback("LEVEL_TABLE", entry[i], i),
                       $sformatf("%s, LEVEL_TABLE[%0d]", what, i));
    endtask

    // Fields the header names must sit where the datasheet puts them
    function void check_state_fields();
      string       names[4] = '{"ADAPT_INIT.BETA", "ADAPT_TARGET.BETA", "LEVEL_INIT.BETA",
                                "MLSE_CTRL.STATES"};
      int unsigned masks[4] = '{BETA_MASK, BETA_MASK, BETA_MASK, STATES_MASK};
      foreach (names[i])
        if (tb_field_lsb(names[i]) < 0)
          tb_log::info($sformatf("field %s not in the header table", names[i]));
        else if (tb_field_mask(names[i]) != masks[i])
          tb_log::error($sformatf("field %s is 0x%08h in the header table, datasheet 0x%08h",
                                  names[i], tb_field_mask(names[i]), masks[i]));
    endfunction

    task write_wide(int index, bit via_table, int unsigned value, bit [3:0] strb,
                    inout int entry[WIDE_ENTRIES]);
      int addr = via_table ? tb_regs::LEVEL_TABLE + 4 * index : ADDR_LEVEL_WIDE + 4 * index;
      env.write_check(addr, value, 0, $sformatf("write to 0x%03h", addr), strb);
      if (WIDE_BUILD || index < LEVEL_ENTRIES)
        entry[index] = byte_merge(entry[index], value, strb & 4'b0011);
    endtask

    task t_regs_states();
      int          entry[WIDE_ENTRIES];
      int          betas[6] = '{127, -128, 1, -1, 0, 77};
      int          inits[4][3] = '{'{64, 0, 0}, '{511, 255, 127}, '{511, 255, -128}, '{97, 13, -40}};
      int unsigned value;
      int unsigned stored;
      int unsigned target_mask = tb_field_mask("ADAPT_TARGET.ALPHA") | BETA_MASK;
      int          index;

      check_state_fields();
      open_channel(3);
      env.reset_both();
      env.run(4);

      // STATES reads the build and ignores writes
      env.read_check(tb_regs::MLSE_CTRL, BUILD_STATES << STATES_LSB, "MLSE_CTRL after reset");
      env.write_check(tb_regs::MLSE_CTRL, ~MLSE_ENABLE, 0, "MLSE_CTRL write to STATES");
      env.read_check(tb_regs::MLSE_CTRL, BUILD_STATES << STATES_LSB, "STATES after a write");
      env.write(tb_regs::MLSE_CTRL, 32'hffff_ffff);
      env.read_check(tb_regs::MLSE_CTRL, MLSE_ENABLE | (BUILD_STATES << STATES_LSB),
                     "MLSE_CTRL with ENABLE");
      env.write(tb_regs::MLSE_CTRL, 0, 4'b0010);
      env.read_check(tb_regs::MLSE_CTRL, MLSE_ENABLE | (BUILD_STATES << STATES_LSB),
                     "MLSE_CTRL after a write of byte 1 alone");
      env.write(tb_regs::MLSE_CTRL, 0);
      env.read_check(tb_regs::MLSE_CTRL, BUILD_STATES << STATES_LSB, "MLSE_CTRL cleared");

      // BETA of ADAPT_INIT and LEVEL_INIT, also written alone by byte 3
      foreach (betas[i]) begin
        value = tb_regs::field("ADAPT_INIT.SCALE", 40 + i) |
            tb_regs::field("ADAPT_INIT.ALPHA", 3 * i) | put(BETA_LSB, 8, betas[i]);
        env.write(ADDR_ADAPT_INIT, value);
        env.read_check(ADDR_ADAPT_INIT, readback("ADAPT_INIT", value),
                       $sformatf("ADAPT_INIT with BETA %0d", betas[i]));
        env.write(tb_regs::LEVEL_INIT, value);
        env.read_check(tb_regs::LEVEL_INIT, readback("LEVEL_INIT", value),
                       $sformatf("LEVEL_INIT with BETA %0d", betas[i]));
      end
      stored = byte_merge(value, 32'h5a5a_5a5a, 4'b1000);
      env.write(ADDR_ADAPT_INIT, 32'h5a5a_5a5a, 4'b1000);
      env.read_check(ADDR_ADAPT_INIT, readback("ADAPT_INIT", stored), "ADAPT_INIT by byte 3");
      env.write(tb_regs::LEVEL_INIT, 32'h5a5a_5a5a, 4'b1000);
      env.read_check(tb_regs::LEVEL_INIT, readback("LEVEL_INIT", stored), "LEVEL_INIT by byte 3");

      // ADAPT_TARGET takes ADAPT_INIT.BETA in MLSE mode and reads 0 in slicer mode
      env.read_check(ADDR_ADAPT_TARGET, 0, "ADAPT_TARGET in slicer mode", target_mask);
      foreach (betas[i]) begin
        env.write(ADDR_ADAPT_INIT, adapt_init(64, 100 + i, betas[i]));
        set_mlse(1);
        env.run(8);
        env.read_check(ADDR_ADAPT_TARGET, put(16, 8, 100 + i) |
                       (WIDE_BUILD ? put(BETA_LSB, 8, betas[i]) : 0),
                       $sformatf("ADAPT_TARGET in MLSE mode with ADAPT_INIT.BETA %0d", betas[i]),
                       target_mask);
        set_mlse(0);
        env.run(8);
        env.read_check(ADDR_ADAPT_TARGET, 0, "ADAPT_TARGET back in slicer mode", target_mask);
      end

      // LEVEL_WIDE and LEVEL_TABLE from presetn, then every word with random
      // data and strobes, entries 0 to 15 also through LEVEL_TABLE
      foreach (entry[i]) entry[i] = reset_wide(i);
      check_wide(entry, "reset");
      repeat (2)
        for (int i = 0; i < WIDE_ENTRIES; i++)
          write_wide(i, i < LEVEL_ENTRIES && tb_rand_chance(40), tb_rand_u32(), 4'(tb_rand_u32()),
                     entry);
      check_wide(entry, "random writes");
      for (int i = 0; i < LEVEL_ENTRIES; i++) begin
        write_wide(i, 1, tb_rand_u32() | 32'h8000, 4'b0011, entry);
        env.read_check(ADDR_LEVEL_WIDE + 4 * i, readback("LEVEL_WIDE", entry[i], i),
                       $sformatf("LEVEL_WIDE[%0d] after a LEVEL_TABLE write", i));
        write_wide(i, 0, tb_rand_u32() & ~32'h8000, 4'b0011, entry);
        env.read_check(tb_regs::LEVEL_TABLE + 4 * i, readback("LEVEL_TABLE", entry[i], i),
                       $sformatf("LEVEL_TABLE[%0d] after a LEVEL_WIDE write", i));
      end

      // INIT from LEVEL_INIT, and a write in the next transfer
      foreach (inits[n]) begin
        level_init(inits[n][0], inits[n][1], inits[n][2]);
        foreach (entry[i]) entry[i] = wide_init(inits[n][0], inits[n][1], inits[n][2], i);
        check_wide(entry, $sformatf("INIT with scale %0d, alpha %0d and beta %0d", inits[n][0],
                                    inits[n][1], inits[n][2]));
      end
      level_init(inits[3][0], inits[3][1], inits[3][2]);
      foreach (entry[i]) entry[i] = wide_init(inits[3][0], inits[3][1], inits[3][2], i);
      index = tb_rand_range(LEVEL_ENTRIES, WIDE_ENTRIES - 1);
      write_wide(index, 0, tb_rand_u32(), 4'b0001, entry);
      check_wide(entry, $sformatf("INIT and a write of entry %0d", index));

      // Kept through rst_n, written during it
      env.rst_n = 0;
      env.run(3);
      index = tb_rand_range(0, WIDE_ENTRIES - 1);
      write_wide(index, 0, tb_rand_u32(), 4'b1111, entry);
      env.run(2);
      env.rst_n = 1;
      env.run(2);
      check_wide(entry, "through rst_n");

      // presetn restores the table and the fields
      env.presetn = 0;
      env.run(4);
      env.presetn = 1;
      env.run(1);
      foreach (entry[i]) entry[i] = reset_wide(i);
      check_wide(entry, "after presetn");
      env.read_check(ADDR_ADAPT_INIT, reset_value("ADAPT_INIT", 0), "ADAPT_INIT after presetn");
      env.read_check(tb_regs::LEVEL_INIT, reset_value("LEVEL_INIT", 0), "LEVEL_INIT after presetn");
      env.read_check(tb_regs::MLSE_CTRL, BUILD_STATES << STATES_LSB, "MLSE_CTRL after presetn");
    endtask

    // -------------------------------------------------------------------------
    // block_invariant
    // -------------------------------------------------------------------------
    // With the table held, every eight-state block that is no overlap-deficit
    // event must decide as the full-length run of the datasheet does on the
    // same FFE outputs. The FFE takes the two-tap design for 1 + D + 0.4375D^2
    // on the long profile 6 dB below its eight-state point, where about 4 % of
    // the blocks are events and some of them differ from the full-length run.
    localparam real INVARIANT_ALPHA = 1.0;
    localparam real INVARIANT_BETA  = 0.4375;
    localparam real INVARIANT_SNR   = 6.0;

    task t_block_invariant();
      int          entry[TABLE_ENTRIES];
      int          shift = 3;
      int unsigned merges;
      real         snr;
      longint      blocks;
      longint      events;
      longint      merge_events;
      longint      event_differs;
      longint      mismatched;
      longint      pushed;
      tb_ber_test  reader = new(env);

      if (!WIDE_BUILD) begin
        tb_log::error("block_invariant needs the eight-state build");
        return;
      end
      if (!reader.read_point(1, snr)) return;
      bring_up(1, 8, snr - INVARIANT_SNR);
      if (tb_chan_design_target2(8, INVARIANT_ALPHA, INVARIANT_BETA) != 0)
        tb_log::error("two-tap design failed");
      for (int k = 0; k < TAPS; k++) coef_b[k] = tb_chan_design2_coef(k);
      foreach (entry[i]) entry[i] = tb_chan_design2_entry(i);
      load_shadow(coef_b, 8);
      commit();
      tb_log::info($sformatf("two-tap design for 1 + %.4fD + %.4fD^2 at %.2f dB, level scale %0d",
                             INVARIANT_ALPHA, INVARIANT_BETA, snr - INVARIANT_SNR,
                             tb_chan_design2_scale()));
      mlse_config(64, shift);
      mlse_mode(entry);
      env.run(LANE_LATENCY + 4);

      tb_mlse8_reset(shift, LANES);
      foreach (entry[i]) tb_mlse8_table(i, rounded_level(entry[i]));
      repeat (length(50000)) begin
        env.step();
        if (vif.late_valid) begin
          tb_mlse8_push(env.cycle - 1 - 60, vif.late_y, vif.late_sym, int'(vif.late_mlse));
          pushed++;
        end
      end
      set_mlse(0);
      env.run(LANE_LATENCY + 4);

      if (tb_mlse8_finish(blocks, events, merge_events, event_differs, mismatched) != 0)
        tb_log::error("eight-state block invariant reported a failure");
      env.read(tb_regs::MLSE_MERGES, merges);
      tb_log::figure($sformatf("block invariant over %0d late-tap vectors: %0d blocks compared, %0d overlap-deficit events, %0d merge events, %0d events that differ from the full-length run, %0d blocks outside an event that differ",
                               pushed, blocks, events, merge_events, event_differs, mismatched));
      tb_log::figure($sformatf("MLSE_MERGES %0d, model %0d, over %0d vectors", merges,
                               tb_bt_mlse_merges(), tb_bt_mlse_vectors()));
      if (mismatched != 0)
        tb_log::error($sformatf("%0d blocks outside an event differ from the full-length run",
                                mismatched));
      if (merges != tb_bt_mlse_merges()) tb_log::error("MLSE_MERGES differs from the model");
      if (blocks < (length(50000) - 10) * (LANES / MLSE_BLOCK))
        tb_log::error("too few blocks compared");
      if (merge_events == 0 || events == 0)
        tb_log::error("no merge or overlap-deficit event, the channel is too clean for the check");
      need_mlse_vectors(length(50000));
    endtask

  endclass

endpackage
