// =============================================================================
// tb_loops_pkg.sv : lane tests of the closed loops and sequencer
// =============================================================================

`timescale 1ns / 10ps

package tb_loops_pkg;

  import dm_pkg::*;
  import tb_lane_pkg::*;
  import tb_ber_pkg::*;

  // ---------------------------------------------------------------------------
  // DPI: loop state of the bit-true model
  // ---------------------------------------------------------------------------
  import "DPI-C" function int tb_bt_seq_state();
  import "DPI-C" function int tb_bt_seq_cause();
  import "DPI-C" function int tb_bt_seq_relocks();
  import "DPI-C" function int tb_bt_cdr_phase();
  import "DPI-C" function int tb_bt_cdr_freq();
  import "DPI-C" function int tb_bt_target_scale();
  import "DPI-C" function int tb_bt_target_alpha();
  import "DPI-C" function int tb_bt_target_beta();
  import "DPI-C" function int tb_bt_adapt_updates();
  import "DPI-C" function int tb_bt_active_tap(input int k);

  // ---------------------------------------------------------------------------
  // DPI: reset values of the preset list
  // ---------------------------------------------------------------------------
  import "DPI-C" function int tb_preset_reset_value(input int index, input int entry);
  import "DPI-C" function int tb_preset_count();

  // ---------------------------------------------------------------------------
  // Loop registers
  // ---------------------------------------------------------------------------
  localparam int ADDR_CDR_CTRL      = 'h400;
  localparam int ADDR_CDR_GAIN      = 'h404;
  localparam int ADDR_CDR_OFFSET    = 'h408;
  localparam int ADDR_CDR_FREQ      = 'h40c;
  localparam int ADDR_CDR_PHASE     = 'h410;
  localparam int ADDR_ADAPT_CTRL    = 'h500;
  localparam int ADDR_ADAPT_INIT    = 'h504;
  localparam int ADDR_ADAPT_TARGET  = 'h508;
  localparam int ADDR_ADAPT_UPDATES = 'h50c;
  localparam int ADDR_SEQ_CTRL      = 'h600;
  localparam int ADDR_SEQ_LOCK      = 'h604;
  localparam int ADDR_SEQ_FREQ      = 'h608;
  localparam int ADDR_SEQ_TIME      = 'h60c;
  localparam int ADDR_SEQ_LIMIT     = 'h610;
  localparam int ADDR_SEQ_STATUS    = 'h614;
  localparam int ADDR_SEQ_RELOCKS   = 'h618;
  localparam int ADDR_SEQ_CMD       = 'h61c;
  localparam int ADDR_SEQ_LOCK_TIME = 'h620;
  localparam int ADDR_SEQ_RANK      = 'h624;
  localparam int ADDR_SEQ_EARLY     = 'h628;
  localparam int ADDR_SEQ_SCORE01   = 'h62c;
  localparam int ADDR_SEQ_SCORE23   = 'h630;
  localparam int ADDR_PRESET_SEL    = 'h088;

  // Reset values of the field table
  localparam int unsigned RESET_CDR_CTRL    = 32'h0000_2020;
  localparam int unsigned RESET_CDR_GAIN    = 32'h0d05_0902;
  localparam int unsigned RESET_ADAPT_CTRL  = 32'h3833_86c2;
  localparam int unsigned RESET_ADAPT_INIT  = 32'h0000_0040;
  localparam int unsigned RESET_SEQ_CTRL    = 32'h0000_000A;
  localparam int unsigned RESET_SEQ_LOCK    = 32'h04cd_1008;
  localparam int unsigned RESET_SEQ_FREQ    = 32'h000b_0dac;
  localparam int unsigned RESET_SEQ_TIME    = 32'h0410_0208;
  localparam int unsigned RESET_SEQ_LIMIT   = 32'h0000_0410;
  localparam int unsigned RESET_SEQ_RANK    = 32'h0000_2074;
  localparam int unsigned RESET_SEQ_EARLY   = 32'h0001_0000;

  // Preset list fields
  localparam int          COEF_INDEX_LSB    = 4;
  localparam int unsigned ST_SEQ_BANK       = 32'h0000_0100;

  localparam int unsigned IRQ_RELOCK_MASK = 32'h40;

  // Search bin of 30 ppm at the default width
  localparam int  FREQ_STEP_224  = 3500;
  localparam int  FREQ_BINS      = 11;
  localparam int  LOCK_LIMIT     = 60000;
  localparam int  CURSOR         = 8;
  localparam int  MARK_TAP       = TAPS - 1;

  // Cold-start settings of the datasheet, the same on every profile. The
  // preset list keeps its reset values.
  localparam int  COLD_MARGIN    = 25;
  localparam int  COLD_LOS_LOW   = 16;
  localparam int  COLD_LOS_HIGH  = 24;

  function automatic bit loop_mapped(int addr);
    return addr inside {ADDR_CDR_CTRL, ADDR_CDR_GAIN, ADDR_CDR_OFFSET, ADDR_CDR_FREQ,
                        ADDR_CDR_PHASE, ADDR_ADAPT_CTRL, ADDR_ADAPT_INIT, ADDR_ADAPT_TARGET,
                        ADDR_ADAPT_UPDATES, ADDR_SEQ_CTRL, ADDR_SEQ_LOCK, ADDR_SEQ_FREQ,
                        ADDR_SEQ_TIME, ADDR_SEQ_LIMIT, ADDR_SEQ_STATUS, ADDR_SEQ_RELOCKS,
                        ADDR_SEQ_CMD, ADDR_SEQ_LOCK_TIME, ADDR_SEQ_RANK, ADDR_SEQ_EARLY,
                        ADDR_SEQ_SCORE01, ADDR_SEQ_SCORE23, ADDR_PRESET_SEL};
  endfunction

  function automatic void reset_preset(int index, output int coef[TAPS], output int cursor);
    for (int k = 0; k < TAPS; k++) coef[k] = tb_preset_reset_value(index, k);
    cursor = tb_preset_reset_value(index, TAPS);
  endfunction

  function automatic int unsigned put(int lsb, int width, longint value);
    return int'((value & ((longint'(1) << width) - 1)) << lsb);
  endfunction

  function automatic int take(int unsigned word, int lsb, int width);
    return int'((word >> lsb) & ((32'd1 << width) - 1));
  endfunction

  function automatic int unsigned seq_ctrl(bit auto_run, bit mlse, bit prbs_lol = 0);
    return put(0, 1, auto_run) | put(1, 1, mlse) | put(2, 1, prbs_lol);
  endfunction

  function automatic int unsigned seq_lock(int win_log2, int thresh, int drift = 16);
    return put(0, 4, win_log2) | put(8, 8, drift) | put(16, 16, thresh);
  endfunction

  function automatic int unsigned seq_freq(int step, int bin_count);
    return put(0, 16, step) | put(16, 4, bin_count);
  endfunction

  function automatic int unsigned seq_time(int dwell, int lock_good, int train, int mlse);
    return put(0, 8, dwell) | put(8, 8, lock_good) | put(16, 8, train) | put(24, 8, mlse);
  endfunction

  function automatic int unsigned seq_limit(int phase_timeout, int lol_count);
    return put(0, 8, phase_timeout) | put(8, 8, lol_count);
  endfunction

  function automatic int unsigned seq_rank(int count, int log2, int step);
    return put(0, 3, count) | put(4, 4, log2) | put(8, 6, step);
  endfunction

  function automatic int unsigned seq_early(int thresh, int start);
    return put(0, 16, thresh) | put(16, 8, start);
  endfunction

  function automatic int unsigned cdr_ctrl(bit freeze, int update_log2, int max_step);
    return put(0, 1, freeze) | put(4, 3, update_log2) | put(8, 6, max_step);
  endfunction

  function automatic int unsigned cdr_gain(int kp_acq, int ki_acq, int kp_trk, int ki_trk);
    return put(0, 5, kp_acq < 0 ? 0 : kp_acq) | put(8, 5, ki_acq) | put(16, 5, kp_trk) |
        put(24, 5, ki_trk);
  endfunction

  function automatic int unsigned adapt_ctrl(bit freeze, bit alpha_en, int mu, int mu_target,
                                             int commit_log2);
    return put(0, 1, freeze) | put(1, 1, alpha_en) | put(4, 4, mu) | put(8, 4, mu_target) |
        put(12, 4, commit_log2);
  endfunction

  function automatic int unsigned adapt_init(int scale, int alpha, int beta = 0);
    return put(0, 9, scale) | put(16, 8, alpha) | put(BETA_LSB, 8, beta);
  endfunction

  function automatic string state_name(int state);
    case (state)
      SEQ_DISABLED: return "disabled";
      SEQ_WAIT_SIGNAL:     return "wait for signal";
      SEQ_FREQ_SEARCH:   return "frequency search";
      SEQ_PHASE_LOCK:    return "phase lock";
      SEQ_TRAIN:    return "FFE training";
      SEQ_MLSE_ENABLE:     return "MLSE enable";
      SEQ_LOCKED:   return "locked";
      SEQ_RANK:     return "preset ranking";
      default:        return "unknown";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Loop tests
  // ---------------------------------------------------------------------------
  class tb_loops;
    tb_env        env;
    lane_vif_t    vif;
    string        test;
    int unsigned  seed;

    // Field masks from the register header
    int unsigned  LANE_EN, OUT_EN, PRBS_EN, COEF_OWNER, THR_DERIVED, APPLY, COMMIT, PUBLISH;
    int unsigned  ST_LOS, ST_LOCKED, ST_PATH_MLSE;

    // Channel and host settings of the run
    int           profile;
    real          snr_db;
    real          ppm;
    real          start_phase;
    int           preset[TAPS];
    int           shadow[TAPS];
    int           preset_cursor;
    int           shadow_cursor;
    bit           own_preset;
    int           scale;
    int           margin = -1;
    int           alpha;
    int           beta;
    int           target_scale;
    bit           adapt_owner;
    bit           mlse;
    int           los_low = -1;
    int           los_high;
    real          los_signal = -1.0;
    real          los_noise;
    int           max_step = 32;
    int           follow;
    int           track;
    int           dither;
    bit           irq_enabled;

    // Cycles of the run
    longint       release_cycle;
    longint       enable_cycle;
    longint       lock_cycle;
    int unsigned  relocks_at_lock;

    function new(tb_env env);
      this.env = env;
      vif      = env.vif;
      seed     = 1;
      void'($value$plusargs("SEED=%d", seed));
      void'($value$plusargs("FOLLOW=%d", follow));
      void'($value$plusargs("TRACK=%d", track));
      void'($value$plusargs("DITHER=%d", dither));
      LANE_EN      = tb_field_mask("CTRL.LANE_EN");
      OUT_EN       = tb_field_mask("CTRL.OUT_EN");
      PRBS_EN      = tb_field_mask("CTRL.PRBS_EN");
      COEF_OWNER   = tb_field_mask("CTRL.COEF_OWNER");
      THR_DERIVED  = tb_field_mask("DP_CTRL.THR_DERIVED");
      APPLY        = tb_field_mask("UPDATE.APPLY");
      COMMIT       = tb_field_mask("COEF_CMD.COMMIT");
      PUBLISH      = tb_field_mask("COEF_CMD.PUBLISH");
      ST_LOS       = tb_field_mask("STATUS.LOS");
      ST_LOCKED    = tb_field_mask("STATUS.LOCKED");
      ST_PATH_MLSE = tb_field_mask("STATUS.PATH_MLSE");
    endfunction

    // -------------------------------------------------------------------------
    // Entry
    // -------------------------------------------------------------------------
    task run(string test);
      int  p = 0;
      real offset = 0.0;
      this.test = test;
      check_header();
      void'($value$plusargs("PROFILE=%d", p));
      void'($value$plusargs("PPM=%f", offset));
      case (test)
        "acq":               t_acq(p, offset);
        "cdr_wrap":          t_cdr_wrap();
        "relock_commit":     t_relock_commit();
        "relock_publish":    t_relock_publish();
        "los_relock":        t_los_relock();
        "drift":             t_drift();
        "host_relock":       t_host_relock();
        "seq_timeouts":      t_seq_timeouts();
        "seq_resets":        t_seq_resets();
        "seq_limits":        t_seq_limits();
        "cdr_limits":        t_cdr_limits();
        "throughput_relock": t_throughput_relock();
        "alpha_adapt":       t_alpha_adapt();
        "dither_tie":        t_dither_tie();
        "beta_bounds":       t_beta_bounds();
        default:             tb_log::error($sformatf("unknown loop test '%s'", test));
      endcase
      env.watch_pi = 0;
    endtask

    // The addresses above come from the datasheet; the header must agree
    // wherever it names the register
    function void check_header();
      string names[$] = '{"CDR_CTRL", "CDR_GAIN", "CDR_OFFSET", "CDR_FREQ", "CDR_PHASE",
                          "ADAPT_CTRL", "ADAPT_INIT", "ADAPT_TARGET", "ADAPT_UPDATES",
                          "SEQ_CTRL", "SEQ_LOCK", "SEQ_FREQ", "SEQ_TIME", "SEQ_LIMIT",
                          "SEQ_STATUS", "SEQ_RELOCKS", "SEQ_CMD", "SEQ_LOCK_TIME",
                          "SEQ_RANK", "SEQ_EARLY", "SEQ_SCORE01", "SEQ_SCORE23",
                          "PRESET_SEL"};
      int    addrs[$] = '{ADDR_CDR_CTRL, ADDR_CDR_GAIN, ADDR_CDR_OFFSET, ADDR_CDR_FREQ,
                          ADDR_CDR_PHASE, ADDR_ADAPT_CTRL, ADDR_ADAPT_INIT, ADDR_ADAPT_TARGET,
                          ADDR_ADAPT_UPDATES, ADDR_SEQ_CTRL, ADDR_SEQ_LOCK, ADDR_SEQ_FREQ,
                          ADDR_SEQ_TIME, ADDR_SEQ_LIMIT, ADDR_SEQ_STATUS, ADDR_SEQ_RELOCKS,
                          ADDR_SEQ_CMD, ADDR_SEQ_LOCK_TIME, ADDR_SEQ_RANK, ADDR_SEQ_EARLY,
                          ADDR_SEQ_SCORE01, ADDR_SEQ_SCORE23, ADDR_PRESET_SEL};
      int    missing = 0;
      foreach (names[i]) begin
        int addr = tb_reg_addr(names[i]);
        if (addr < 0) missing++;
        else if (addr != addrs[i])
          tb_log::error($sformatf("%s at 0x%03h in the header table, datasheet 0x%03h", names[i],
                                  addr, addrs[i]));
      end
      if (missing) tb_log::info($sformatf("%0d loop registers not in the header table", missing));
    endfunction

    // -------------------------------------------------------------------------
    // Register helpers
    // -------------------------------------------------------------------------
    task read_status(output int state, output int cause, output int bin_index);
      int unsigned word;
      env.read(ADDR_SEQ_STATUS, word);
      state     = take(word, 0, 3);
      cause     = take(word, 4, 3);
      bin_index = take(word, 8, 4);
    endtask

    task read_relocks(output int unsigned count);
      env.read(ADDR_SEQ_RELOCKS, count);
    endtask

    task read_coef_status(output int count, output int source);
      int unsigned word;
      env.read(tb_regs::COEF_STATUS, word);
      count  = take(word, 16, 16);
      source = take(word, 1, 3);
    endtask

    // Polls SEQ_STATUS until the state is reached
    task wait_state(int state, longint limit, string what, output bit seen);
      int     now;
      int     cause;
      int     bin_index;
      longint start = env.cycle;
      seen = 0;
      do begin
        read_status(now, cause, bin_index);
        if (now == state) seen = 1;
      end while (!seen && env.cycle - start < limit);
      if (!seen)
        tb_log::error($sformatf("%s: sequencer not in %s after %0d cycles (state %0d, %s)", what,
                                state_name(state), limit, now, state_name(now)));
    endtask

    // Polls STATUS.LOCKED and returns the cycle of the first read that saw it
    task wait_lock(longint limit, longint from, string what, output bit locked);
      int unsigned status;
      int          state;
      int          cause;
      int          bin_index;
      locked = 0;
      do begin
        env.read(tb_regs::STATUS, status);
        locked = (status & ST_LOCKED) != 0;
      end while (!locked && env.cycle - from < limit);
      read_status(state, cause, bin_index);
      if (!locked) begin
        tb_log::error($sformatf("%s: no lock within %0d cycles, sequencer in %s, bin %0d, last cause %0d",
                                what, limit, state_name(state), bin_index, cause));
        return;
      end
      lock_cycle = env.apb.access_cycle;
      read_relocks(relocks_at_lock);
      if (state != SEQ_LOCKED)
        tb_log::error($sformatf("%s: STATUS.LOCKED set with the sequencer in %s", what,
                                state_name(state)));
    endtask

    task check_field(int addr, int lsb, int width, int expected, string what);
      int unsigned word;
      env.read(addr, word);
      if (take(word, lsb, width) != expected)
        tb_log::error($sformatf("%s: read %0d, expected %0d", what, take(word, lsb, width),
                                expected));
    endtask

    task write_at(longint access, int addr, int unsigned data, output bit err);
      env.wait_apb();
      if (env.cycle >= access)
        tb_log::error($sformatf("write to 0x%03h planned for cycle %0d, already at %0d", addr,
                                access, env.cycle));
      while (env.cycle < access - 1) env.step();
      env.apb.start(1, addr, data, 4'hf);
      env.wait_apb();
      err = env.apb.err;
      if (env.apb.access_cycle != access)
        tb_log::error($sformatf("write to 0x%03h in cycle %0d, planned %0d", addr,
                                env.apb.access_cycle, access));
    endtask

    task run_until(longint cycle);
      env.wait_apb();
      while (env.cycle < cycle) env.step();
    endtask

    // -------------------------------------------------------------------------
    // Channel and bring-up
    // -------------------------------------------------------------------------
    function real point(int profile);
      tb_ber_test reader = new(env);
      real        snr = 0.0;
      if (!reader.read_point(profile, snr)) tb_log::error("no SNR point for the profile");
      return snr;
    endfunction

    function real point_alpha(int profile);
      tb_ber_test reader = new(env);
      real        snr = 0.0;
      if (!reader.read_point(profile, snr)) tb_log::error("no SNR point for the profile");
      return reader.alpha;
    endfunction

    function real point_beta(int profile);
      tb_ber_test reader = new(env);
      real        snr = 0.0;
      if (!reader.read_point(profile, snr)) tb_log::error("no SNR point for the profile");
      return reader.beta;
    endfunction

    task open(int profile, real snr_db, real ppm);
      this.profile = profile;
      this.snr_db  = snr_db;
      this.ppm     = ppm;
      start_phase  = real'(tb_rand_range(0, 999)) / 1000.0;
      if (tb_chan_open(profile, seed, LANES) != 0)
        tb_log::error($sformatf("channel profile %0d did not open", profile));
      if (snr_db > 0.0) tb_chan_set_snr(snr_db);
      tb_loops_set_ppm(ppm);
      tb_loops_set_phase(start_phase);
      env.watch_pi = 0;
      env.sb.restart_data();
      env.sb.data_centred = 1;
    endtask

    // The lane stays in reset while the LOS levels are measured on the
    // channel, with the signal and without it. The thresholds go a third and
    // half of the way from the noise to the signal.
    task reset_lane(bit measure_los);
      real signal;
      real noise;
      env.rst_n   = 0;
      env.presetn = 0;
      los_signal  = -1.0;
      env.run(4);
      if (measure_los) begin
        mean_level(64, signal);
        tb_chan_set_los(1);
        env.run(8);
        mean_level(64, noise);
        tb_chan_set_los(0);
        env.run(8);
        los_low    = int'(noise + (signal - noise) / 3.0);
        los_high   = int'(noise + (signal - noise) / 2.0);
        los_signal = signal;
        los_noise  = noise;
        tb_log::info($sformatf("mean |sample| %.1f with signal, %.1f without, LOS levels %0d and %0d",
                               signal, noise, los_low, los_high));
        if (los_high > 255 || los_low <= noise + 2.0)
          tb_log::error("no LOS threshold separates signal from noise");
      end
      env.rst_n     = 1;
      env.presetn   = 1;
      release_cycle = env.cycle;
    endtask

    function real mean_sample();
      longint sum = 0;
      for (int p = 0; p < SLICES; p++) begin
        int value = $signed(env.adc.vector[SAMPLE_W*p+:SAMPLE_W]);
        sum += value < 0 ? -value : value;
      end
      return real'(sum) / SLICES;
    endfunction

    task automatic mean_level(int cycles, output real level);
      real sum = 0.0;
      repeat (cycles) begin
        env.step();
        sum += mean_sample();
      end
      level = sum / cycles;
    endtask

    task design_set(int cursor, output int coef[TAPS], output int level);
      if (tb_chan_design(cursor) != 0) tb_log::error("channel FFE design failed");
      for (int k = 0; k < TAPS; k++) coef[k] = tb_chan_design_coef(k);
      level = tb_chan_design_scale();
    endtask

    task design_target(int cursor, real target_alpha, output int coef[TAPS], output int level);
      if (tb_chan_design_target(cursor, target_alpha) != 0)
        tb_log::error("channel 1 + alpha D design failed");
      for (int k = 0; k < TAPS; k++) coef[k] = tb_chan_design_coef(k);
      level = tb_chan_design_scale();
    endtask

    task design_target2(int cursor, real target_alpha, real target_beta, output int coef[TAPS],
                        output int level);
      if (tb_chan_design_target2(cursor, target_alpha, target_beta) != 0)
        tb_log::error("channel 1 + alpha D + beta D^2 design failed");
      for (int k = 0; k < TAPS; k++) coef[k] = tb_chan_design2_coef(k);
      level = tb_chan_design2_scale();
    endtask

    task load_staging(int coef[TAPS], int cursor);
      for (int k = 0; k < TAPS; k++) env.write(tb_regs::STAGING_COEF + 4 * k, coef[k] & 'h3ff);
      env.write(tb_regs::STAGING_CURSOR, cursor);
    endtask

    task load_shadow(int coef[TAPS], int cursor);
      for (int k = 0; k < TAPS; k++) env.write(tb_regs::SHADOW_COEF + 4 * k, coef[k] & 'h3ff);
      env.write(tb_regs::SHADOW_CURSOR, cursor);
    endtask

    task publish_preset(int coef[TAPS], int cursor, int index);
      load_staging(coef, cursor);
      env.write(tb_regs::COEF_CMD, PUBLISH | put(COEF_INDEX_LSB, 2, index));
    endtask

    task set_rank_count(int count);
      int unsigned word;
      env.read(ADDR_SEQ_RANK, word);
      env.write(ADDR_SEQ_RANK, (word & ~32'h7) | put(0, 3, count));
    endtask

    // Host setup before the lane enable: shadow loaded for MLSE enable,
    // target scale, derived thresholds. Under host ownership the sequencer
    // commits the shadow bank at MLSE enable, so a shadow left at the
    // identity set would break the lock there. The reliability margin is 3/8
    // of the scale, which the reset lock-test values assume.
    //
    // A test with a preset of its own publishes it to index 0 and sets
    // SEQ_RANK.COUNT to 1, so the sequencer loads that preset alone and the
    // acquisition keeps the timing of a single preset without ranking.
    task program_host();
      if (own_preset) begin
        publish_preset(preset, preset_cursor, 0);
        set_rank_count(1);
      end
      if (!adapt_owner) load_shadow(shadow, shadow_cursor);
      env.write(ADDR_ADAPT_INIT, adapt_init(target_scale > 0 ? target_scale : scale, alpha, beta));
      env.write(tb_regs::SLICER_CFG, tb_regs::field("SLICER_CFG.SCALE", scale) |
                tb_regs::field("SLICER_CFG.MARGIN", margin >= 0 ? margin : 3 * scale / 8) |
                tb_regs::field("SLICER_CFG.FOLLOW", follow));
      env.write(tb_regs::DP_CTRL, THR_DERIVED);
      if (dither) env.write(ADDR_ADAPT_CTRL, RESET_ADAPT_CTRL | tb_field_mask("ADAPT_CTRL.DITHER"));
      env.write(tb_regs::UPDATE, APPLY);
      if (los_low >= 0)
        env.write(tb_regs::LOS_THRESH, tb_regs::field("LOS_THRESH.LOW", los_low) |
                  tb_regs::field("LOS_THRESH.HIGH", los_high));

      // At a reduced width the search grid stays at 30 ppm per bin. The
      // detector sums fewer positions there, so every gain shift is lowered
      // by log2 of the width ratio to keep the loop bandwidth of the full lane.
      if (LANES != LANE_WIDTH_DEFAULT) begin
        int shift = int'($ln(real'(LANE_WIDTH_DEFAULT) / LANES) / $ln(2.0) + 0.5);
        env.write(ADDR_SEQ_FREQ, seq_freq((FREQ_STEP_224 * LANES + LANE_WIDTH_DEFAULT / 2) /
                                          LANE_WIDTH_DEFAULT, FREQ_BINS));
        env.write(ADDR_CDR_GAIN, cdr_gain(2 - shift, 9 - shift, 5 - shift, 13 - shift));
      end
      if (adapt_owner) env.write(tb_regs::CTRL, COEF_OWNER);
      env.write(ADDR_SEQ_CTRL, seq_ctrl(1, mlse) | put(3, 1, track));
    endtask

    task enable_lane();
      env.write(tb_regs::CTRL, LANE_EN | OUT_EN | PRBS_EN | (adapt_owner ? COEF_OWNER : 0));
      enable_cycle = env.apb.access_cycle;
      env.pi_max_step = max_step;
      env.pi_last     = -1;
      env.watch_pi    = 1;
    endtask

    // Cold start on the channel at its BER point: the preset list at reset,
    // slicer margin and LOS levels from the cold-start settings, the slicer
    // and L on the scale tracker, and the scale registers at reset. Under
    // host ownership in MLSE mode the host's shadow holds the 1 + alpha D
    // design at the alpha of the point, which the sequencer commits at MLSE
    // enable together with a level table from ADAPT_INIT. The LOS levels
    // measured in reset are only checked against the cold-start levels.
    // The preset kept here is entry 0 of the list, which the first ranking
    // slot loads.
    task cold_start();
      reset_preset(0, preset, preset_cursor);
      own_preset    = 0;
      shadow_cursor = CURSOR;
      scale         = tb_reg_reset("ADAPT_INIT", 0) & tb_field_mask("ADAPT_INIT.SCALE");
      margin        = COLD_MARGIN;
      follow        = 1;
      track         = 1;
      if (los_signal >= 0.0 && (COLD_LOS_LOW <= los_noise + 2.0 || COLD_LOS_HIGH >= los_signal))
        tb_log::error($sformatf("cold-start LOS levels do not separate %.1f from %.1f", los_noise,
                                los_signal));
      los_low  = COLD_LOS_LOW;
      los_high = COLD_LOS_HIGH;
    endtask

    task bring_up(int profile, real ppm, bit adapt_owner = 0, bit mlse = 1,
                  bit measure_los = 0, real snr_offset = 0.0);
      string owner;
      real   target_alpha;
      this.adapt_owner = adapt_owner;
      this.mlse        = mlse;
      open(profile, point(profile) + snr_offset, ppm);
      reset_lane(measure_los);
      cold_start();

      // MLSE-mode set, on the two-tap target in the eight-state build
      beta = 0;
      if (!adapt_owner && mlse) begin
        target_alpha = point_alpha(profile);
        if (WIDE_BUILD) begin
          design_target2(CURSOR, target_alpha, point_beta(profile), shadow, target_scale);
          beta = int'($floor(256.0 * point_beta(profile) + 0.5));
        end else design_target(CURSOR, target_alpha, shadow, target_scale);
        alpha = int'($floor(256.0 * target_alpha + 0.5));
        if (alpha > 255) alpha = 255;
      end else begin
        shadow        = preset;
        shadow_cursor = preset_cursor;
        target_scale  = scale;
        alpha         = 0;
      end

      program_host();
      owner = adapt_owner ? "adaptation" : "host";
      tb_log::info($sformatf("profile %s at %.2f dB, %.1f ppm, start phase %.3f UI, cold start, %s ownership",
                             tb_chan_name(profile), snr_db, ppm, start_phase, owner));
      if (!adapt_owner && mlse)
        tb_log::info($sformatf("MLSE-mode shadow at alpha %0d/256, beta %0d/256, target scale %0d",
                               alpha, beta, target_scale));
    endtask

    task acquire(string what, output bit locked);
      enable_lane();
      wait_lock(LOCK_LIMIT, enable_cycle, what, locked);
      if (locked) tb_log::figure($sformatf("lock cycle %0d", lock_cycle - enable_cycle));
    endtask

    // Decoded data against the transmitter over the given symbol count,
    // aligned anew on the first clean beat
    task measure_data(longint symbols, string what, real limit);
      longint cycles = (symbols + LANES - 1) / LANES;
      env.sb.restart_data();
      env.sb.data_centred = 1;
      env.run(LANE_LATENCY + 4);
      env.sb.check_data = 1;
      env.run(cycles + 40);
      env.sb.check_data = 0;
      tb_log::figure($sformatf("%s: %0d symbols checked, %0d bit errors, BER %.3e (%0d beats skipped)",
                               what, env.sb.data_beats * LANES, env.sb.data_errors, env.sb.ber(),
                               env.sb.data_skipped));
      if (env.sb.data_beats * LANES < symbols)
        tb_log::error($sformatf("%s: only %0d symbols checked against the transmitter", what,
                                env.sb.data_beats * LANES));
      if (env.sb.ber() >= limit)
        tb_log::error($sformatf("%s: BER %.3e not below %.1e", what, env.sb.ber(), limit));
    endtask

    // Relocks during an acquisition are allowed, none after the lock
    task check_still_locked(string what);
      int unsigned status;
      int unsigned relocks;
      env.read(tb_regs::STATUS, status);
      read_relocks(relocks);
      if (!(status & ST_LOCKED)) tb_log::error({what, ": lock lost"});
      if (relocks != relocks_at_lock)
        tb_log::error($sformatf("%s: %0d relocks since the lock", what,
                                relocks - relocks_at_lock));
    endtask

    // -------------------------------------------------------------------------
    // acq
    // -------------------------------------------------------------------------
    task t_acq(int profile, real ppm);
      bit          locked;
      int unsigned lock_time;
      bring_up(profile, ppm);
      acquire($sformatf("acquisition %s %.0f ppm", tb_chan_name(profile), ppm), locked);
      if (!locked) return;
      env.read(ADDR_SEQ_LOCK_TIME, lock_time);
      tb_log::info($sformatf("SEQ_LOCK_TIME %0d, CDR_FREQ model %0d", lock_time, tb_bt_cdr_freq()));
      measure_data(1000000, "after lock", 1.0e-3);
      check_still_locked("after the BER window");
    endtask

    // -------------------------------------------------------------------------
    // cdr_wrap
    // -------------------------------------------------------------------------
    // At +150 ppm with the reset MAX_STEP, then at -150 ppm with MAX_STEP cut
    // to a little above the rate the loop must follow, so the monitor bites
    task t_cdr_wrap();
      real offsets[2] = '{150.0, -150.0};
      foreach (offsets[i]) begin
        bit     locked;
        real    codes_per_update;
        longint wraps;
        longint cycles;
        int     tight;

        env.sb.restart_data();
        max_step = 32;
        bring_up(0, offsets[i]);
        acquire($sformatf("cdr_wrap at %.0f ppm", offsets[i]), locked);
        if (!locked) continue;

        codes_per_update = offsets[i] * 1.0e-6 * LANES * 128.0 * 4.0;
        if (codes_per_update < 0.0) codes_per_update = -codes_per_update;
        tight = int'(codes_per_update) + 1;
        if (i == 1 && tight < max_step) begin
          env.write(ADDR_CDR_CTRL, cdr_ctrl(0, 2, tight));
          env.run(8);
          env.pi_max_step = tight;
          tb_log::info($sformatf("MAX_STEP %0d for %.2f codes per update", tight,
                                 codes_per_update));
        end

        // Enough cycles for 50 UI wraps, of which 40 must be seen
        wraps  = env.pi_wraps;
        cycles = longint'(50.0 / (150.0e-6 * LANES));
        if (cycles * LANES < 200000) cycles = (200000 + LANES - 1) / LANES;
        measure_data(cycles * LANES, $sformatf("%.0f ppm through the wraps", offsets[i]), 1.0e-3);
        wraps = env.pi_wraps - wraps;
        tb_log::figure($sformatf("cdr_wrap %.0f ppm: %0d UI wraps in %0d cycles, largest pi_code step %0d, MAX_STEP %0d",
                                 offsets[i], wraps, cycles, env.pi_largest, env.pi_max_step));
        if (wraps < 40) tb_log::error($sformatf("only %0d UI wraps", wraps));
        check_still_locked("through the wraps");

        // MAX_STEP below the rate the loop must follow: every update clamps,
        // the phase falls behind, and no step may pass the limit
        if (i == 1) begin
          // The update edge of the write cycle still takes the old limit, and
          // pi_code shows it two cycles later
          env.write(ADDR_CDR_CTRL, cdr_ctrl(0, 2, 1));
          env.run(8);
          env.pi_max_step = 1;
          env.pi_largest  = 0;
          env.run(400);
          tb_log::figure($sformatf("cdr_wrap MAX_STEP 1 at %.0f ppm: largest pi_code step %0d",
                                   offsets[i], env.pi_largest));
          env.write(ADDR_CDR_CTRL, cdr_ctrl(0, 2, max_step));
        end
        env.watch_pi = 0;
      end
      if (env.pi_violations) tb_log::error("pi_code steps above MAX_STEP");
    endtask

    // -------------------------------------------------------------------------
    // relock_commit
    // -------------------------------------------------------------------------
    // Expected outcome for a commit requested d cycles after the first cycle
    // of wait for signal (the preset load request), with the relock taken
    // from locked: whether the write is refused, count of commits taken,
    // LAST_SOURCE and whether the active bank ends as the shadow set. The
    // sequencer holds the bank from wait for signal on, so only the commits
    // made in locked are taken.
    function void host_outcome(int d, output bit refused, output int count, output int source,
                               output bit shadow_won);
      refused    = d >= 0;
      count      = d < 0 ? 2 : 1;
      source     = 1;
      shadow_won = 0;
    endfunction

    // The relock by command leaves wait for signal after one cycle, and the
    // first slot of the ranking loads preset 0 in the cycle after that
    function void adapt_outcome(int d, output int count, output int source);
      count  = d < 0 ? 3 : 2;
      source = 1;
    endfunction

    task check_active(bit shadow_won, string what);
      int unsigned word;
      int          expected = shadow_won ? shadow[MARK_TAP] : preset[MARK_TAP];
      env.read(tb_regs::ACTIVE_COEF + 4 * MARK_TAP, word);
      if ($signed(word) != expected)
        tb_log::error($sformatf("%s: active tap %0d is %0d, expected the %s value %0d", what,
                                MARK_TAP, $signed(word), shadow_won ? "shadow" : "preset",
                                expected));
      if (tb_bt_active_tap(MARK_TAP) != expected)
        tb_log::error($sformatf("%s: model active tap %0d is %0d, expected %0d", what, MARK_TAP,
                                tb_bt_active_tap(MARK_TAP), expected));
    endtask

    // LOS windows start at the first vector after rst_n. With one low window
    // to assert, a signal cut at the start of window w asserts LOS in cycle
    // w + W + 8, and the relock takes the edge ending that cycle.
    localparam int LOS_WIN_LOG2 = 4;

    task host_trial(int d);
      int     window = 1 << LOS_WIN_LOG2;
      longint cut;
      longint start;
      int     count_before;
      int     count_after;
      int     source;
      int     count_expected;
      int     source_expected;
      bit     refused;
      bit     shadow_won;
      bit     err;
      bit     seen;
      int     state;
      int     cause;
      int     bin_index;

      // Shadow into active from lock, then the counter as it stands
      wait_state(SEQ_LOCKED, 3000, $sformatf("lock before offset %0d", d), seen);
      if (!seen) return;
      env.write_check(tb_regs::COEF_CMD, COMMIT, 0, "host commit in locked");
      env.run(6);
      read_coef_status(count_before, source);
      check_active(1, $sformatf("host commit before offset %0d", d));

      cut = release_cycle + ((env.cycle + 4 - release_cycle + window - 1) / window) * window;
      start = cut + window + 9;
      run_until(cut);
      tb_chan_set_los(1);
      write_at(start + d, tb_regs::COEF_CMD, COMMIT, err);
      host_outcome(d, refused, count_expected, source_expected, shadow_won);
      if (err != refused)
        tb_log::error($sformatf("host commit at offset %0d: pslverr %0b, expected %0b", d, err,
                                refused));
      run_until(start + 12);

      read_status(state, cause, bin_index);
      read_coef_status(count_after, source);
      tb_log::info($sformatf("host commit at offset %0d of the relock in cycle %0d: %0d commits, LAST_SOURCE %0d, state %s, cause %0d",
                             d, start, (count_after - count_before) & 'hffff, source,
                             state_name(state), cause));
      if (cause != CAUSE_LOS || state != SEQ_WAIT_SIGNAL)
        tb_log::error($sformatf("offset %0d: no LOS relock seen (state %0d, cause %0d)", d, state,
                                cause));
      if (((count_after - count_before) & 'hffff) != count_expected)
        tb_log::error($sformatf("offset %0d under host ownership: %0d commits taken, expected %0d",
                                d, (count_after - count_before) & 'hffff, count_expected));
      if (source != source_expected)
        tb_log::error($sformatf("offset %0d under host ownership: LAST_SOURCE %0d, expected %0d",
                                d, source, source_expected));
      check_active(shadow_won, $sformatf("offset %0d under host ownership", d));

      tb_chan_set_los(0);
      wait_state(SEQ_LOCKED, 3000, "signal back", seen);
    endtask

    // The engine commits at m = 33 of every sequence, m counting cycles
    // modulo 2**COMMIT_LOG2 from the first cycle after rst_n
    localparam int COMMIT_LOG2 = 6;

    task adapt_trial(int d);
      int     period = 1 << COMMIT_LOG2;
      longint commit_cycle;
      longint command;
      int     count_before;
      int     count_after;
      int     source;
      int     count_expected;
      int     source_expected;
      bit     err;
      bit     seen;
      int     state;
      int     cause;
      int     bin_index;

      wait_state(SEQ_TRAIN, 4000, "training before the trial", seen);
      if (!seen) return;
      env.run(3 * period);
      commit_cycle = release_cycle + ((env.cycle + 40 - release_cycle) / period) * period + 33;
      if (commit_cycle < env.cycle + 40) commit_cycle += period;
      command = commit_cycle - d - 1;

      run_until(commit_cycle - 30);
      read_coef_status(count_before, source);
      if (source != 4)
        tb_log::error($sformatf("offset %0d: LAST_SOURCE %0d before the trial, no adaptation commit seen",
                                d, source));
      write_at(command, ADDR_SEQ_CMD, 1, err);
      if (err) tb_log::error("SEQ_CMD.RELOCK refused");
      write_at(command + 2, tb_regs::COEF_CMD, COMMIT, err);
      if (!err) tb_log::error($sformatf("offset %0d: host commit under adaptation ownership accepted",
                                        d));
      run_until(command + 13);

      read_status(state, cause, bin_index);
      read_coef_status(count_after, source);
      adapt_outcome(d, count_expected, source_expected);
      tb_log::info($sformatf("adaptation commit at offset %0d of the relock in cycle %0d: %0d commits, LAST_SOURCE %0d",
                             d, command + 1, (count_after - count_before) & 'hffff, source));
      if (cause != CAUSE_HOST)
        tb_log::error($sformatf("offset %0d: relock cause %0d, expected %0d", d, cause,
                                CAUSE_HOST));
      if (((count_after - count_before) & 'hffff) != count_expected)
        tb_log::error($sformatf("offset %0d under adaptation ownership: %0d commits taken, expected %0d",
                                d, (count_after - count_before) & 'hffff, count_expected));
      if (source != source_expected)
        tb_log::error($sformatf("offset %0d under adaptation ownership: LAST_SOURCE %0d, expected %0d",
                                d, source, source_expected));
      check_active(0, $sformatf("offset %0d under adaptation ownership", d));
    endtask

    task t_relock_commit();
      // Host ownership on the ideal channel, relocks by loss of signal from
      // locked. The shadow differs from the preset in the marked tap.
      bring_up_fast(1, 1, 1, 1);
      shadow[MARK_TAP] += 3;
      load_shadow(shadow, shadow_cursor);
      enable_lane();
      for (int d = -2; d <= 2; d++) host_trial(d);

      // Adaptation ownership, relocks by command while the engine trains.
      // Every lock-test window is good, so the lane reaches training quickly.
      env.watch_pi = 0;
      bring_up(0, 0.0, 1, 1);
      env.write(ADDR_SEQ_LOCK, seq_lock(4, 'hffff, 255));
      env.write(ADDR_SEQ_FREQ, seq_freq(0, 1));
      env.write(ADDR_SEQ_TIME, seq_time(1, 1, 255, 1));
      env.write(ADDR_ADAPT_CTRL, adapt_ctrl(0, 1, 12, 4, COMMIT_LOG2));
      enable_lane();
      for (int d = -2; d <= 2; d++) adapt_trial(d);
    endtask

    // -------------------------------------------------------------------------
    // relock_publish
    // -------------------------------------------------------------------------
    task check_bank(int coef[TAPS], int cursor, string what);
      int unsigned word;
      int          wrong = 0;
      for (int k = 0; k < TAPS; k++) begin
        env.read(tb_regs::ACTIVE_COEF + 4 * k, word);
        if ($signed(word) != coef[k] || tb_bt_active_tap(k) != coef[k]) wrong++;
      end
      env.read(tb_regs::ACTIVE_CURSOR, word);
      if (word != cursor || tb_bt_active_cursor() != cursor) wrong++;
      if (wrong)
        tb_log::error($sformatf("%s: %0d active entries differ from the published set", what,
                                wrong));
    endtask

    task t_relock_publish();
      int  update[TAPS];
      int  update_cursor = CURSOR + 1;
      bit  locked;
      bit  err;

      // Preset 0 one tap later, at the next cursor. The sequencer uses
      // preset 0 alone, so every relock loads it.
      bring_up(0, 0.0);
      set_rank_count(1);
      for (int k = 0; k < TAPS; k++) update[k] = k > 0 ? preset[k-1] : 0;
      update_cursor = preset_cursor + 1;
      enable_lane();
      env.run(100);

      // One staging write more before every relock, then the publish
      for (int i = 0; i <= TAPS + 1; i++) begin
        if (i < TAPS) env.write(tb_regs::STAGING_COEF + 4 * i, update[i] & 'h3ff);
        else if (i == TAPS) env.write(tb_regs::STAGING_CURSOR, update_cursor);
        else env.write(tb_regs::COEF_CMD, PUBLISH);
        env.write(ADDR_SEQ_CMD, 1);
        env.run(6);
        if (i <= TAPS) check_bank(preset, preset_cursor, $sformatf("relock after staging write %0d", i));
        else check_bank(update, update_cursor, "relock after the publish");
      end

      // Acquisition from the new set
      preset        = update;
      preset_cursor = update_cursor;
      env.write(ADDR_SEQ_CMD, 1);
      enable_cycle = env.apb.access_cycle;
      wait_lock(LOCK_LIMIT, enable_cycle, "acquisition from the published update", locked);
      if (locked) tb_log::figure($sformatf("lock cycle %0d", lock_cycle - enable_cycle));
    endtask

    // -------------------------------------------------------------------------
    // los_relock
    // -------------------------------------------------------------------------
    task t_los_relock();
      bit          locked;
      bit          seen;
      int unsigned relocks;
      int unsigned irq_status;
      int unsigned status;
      int          state;
      int          cause;
      int          bin_index;
      longint      back;

      bring_up(0, 21.0, 0, 1, 1);
      acquire("first acquisition", locked);
      if (!locked) return;
      measure_data(200000, "before the signal loss", 1.0e-3);
      env.write(tb_regs::IRQ_STATUS, 'h7f);

      tb_chan_set_los(1);
      wait_state(SEQ_WAIT_SIGNAL, 4000, "loss of signal", seen);
      env.read(tb_regs::STATUS, status);
      read_status(state, cause, bin_index);
      read_relocks(relocks);
      env.read(tb_regs::IRQ_STATUS, irq_status);
      if (!(status & ST_LOS)) tb_log::error("STATUS.LOS not set during the loss of signal");
      if (status & ST_LOCKED) tb_log::error("STATUS.LOCKED set during the loss of signal");
      if (cause != CAUSE_LOS) tb_log::error($sformatf("relock cause %0d, expected 1", cause));
      if (relocks != relocks_at_lock + 1)
        tb_log::error($sformatf("SEQ_RELOCKS %0d, expected %0d", relocks, relocks_at_lock + 1));
      if (!(irq_status & IRQ_RELOCK_MASK)) tb_log::error("IRQ_STATUS.RELOCK not set");

      // The sequencer waits as long as the signal is gone
      env.run(3000);
      read_status(state, cause, bin_index);
      if (state != SEQ_WAIT_SIGNAL)
        tb_log::error($sformatf("sequencer left wait for signal during LOS (%s)",
                                state_name(state)));

      tb_chan_set_los(0);
      back = env.cycle;
      wait_lock(LOCK_LIMIT, back, "acquisition after the signal returned", locked);
      if (!locked) return;
      tb_log::figure($sformatf("lock cycle %0d after the signal returned", lock_cycle - back));
      measure_data(1000000, "after the relock", 1.0e-3);
      check_still_locked("after the relock");
    endtask

    // -------------------------------------------------------------------------
    // drift
    // -------------------------------------------------------------------------
    // Sign-error LMS moves a tap by 2**-MU of an LSB per update and updates
    // once per cycle, so a one-LSB correction takes at least 2**MU cycles.
    // That is taken as the time constant. The bias is worth about one code
    // of phase at the detector gain of the design channels. The phase is
    // averaged over each time constant, since the loop jitter alone moves
    // single readings by several codes.
    task t_drift();
      int unsigned word;
      int          mu;
      longint      tau;
      int          bias;
      int          main_tap;
      int          precursor;
      int          reference;
      real         mean[11];
      real         movement;
      real         largest_move = 0.0;
      int          at_limit = 0;
      int unsigned updates_before;
      int unsigned updates_after;
      bit          locked;

      bring_up(0, 0.0, 1, 1);
      acquire("drift acquisition", locked);
      if (!locked) return;
      env.read(ADDR_ADAPT_CTRL, word);
      mu   = take(word, 4, 4);
      tau  = longint'(1) << mu;
      bias = 4 * LANES;
      tb_log::figure($sformatf("drift: MU %0d, time constant about %0d cycles, run %0d cycles, CDR_OFFSET %0d",
                               mu, tau, 10 * tau, bias));
      env.read(tb_regs::ACTIVE_COEF + 4 * CURSOR, word);
      main_tap = $signed(word);
      env.read(tb_regs::ACTIVE_COEF + 4 * (CURSOR - 1), word);
      precursor = $signed(word);
      env.read(ADDR_ADAPT_UPDATES, updates_before);
      env.read(ADDR_CDR_PHASE, word);
      reference = take(word, 0, 19);

      env.write(ADDR_CDR_OFFSET, bias & 'hffff);
      for (int t = 1; t <= 10; t++) begin
        real    sum = 0.0;
        longint count = 0;
        longint start = env.cycle;
        while (env.cycle - start < tau) begin
          int difference;
          env.run(62);
          env.read(ADDR_CDR_PHASE, word);
          difference = (take(word, 0, 19) - reference) & 'h7ffff;
          if (difference >= 'h40000) difference -= 'h80000;
          sum += real'(difference) / 4096.0;
          count++;
        end
        mean[t] = sum / count;
        tb_log::info($sformatf("drift: mean phase %.2f codes from the lock point over time constant %0d",
                               mean[t], t));
        if (t > 3) begin
          movement = mean[t] - mean[3];
          if (movement < 0.0) movement = -movement;
          if (movement > largest_move) largest_move = movement;
        end
        for (int k = 0; k < TAPS; k++) begin
          env.read(tb_regs::ACTIVE_COEF + 4 * k, word);
          if ($signed(word) >= 511 || $signed(word) <= -512) at_limit++;
        end
        env.read(tb_regs::ACTIVE_CURSOR, word);
        if (word != CURSOR) tb_log::error($sformatf("active cursor moved to %0d", word));
        env.read(tb_regs::ACTIVE_COEF + 4 * CURSOR, word);
        if ($signed(word) != main_tap) tb_log::error("main tap changed under adaptation");
        env.read(tb_regs::ACTIVE_COEF + 4 * (CURSOR - 1), word);
        if ($signed(word) != precursor)
          tb_log::error("first precursor tap changed under adaptation");
      end
      env.read(ADDR_ADAPT_UPDATES, updates_after);
      tb_log::figure($sformatf("drift: mean phase moved %.2f codes after 3 time constants, %0d tap readings at a limit, %0d updates",
                               largest_move, at_limit, updates_after - updates_before));

      // Bounds: 4 codes is 1/32 UI, and an update in at least half the cycles
      if (largest_move > 4.0)
        tb_log::error($sformatf("mean phase drifted %.2f codes after settling", largest_move));
      if (at_limit) tb_log::error("a tap reached its limit");
      if (updates_after - updates_before < 5 * tau)
        tb_log::error("adaptation updated in fewer than half the cycles");
      measure_data(1000000, "drift, last window", 1.0e-3);
      check_still_locked("after the drift run");
    endtask

    // -------------------------------------------------------------------------
    // alpha_adapt
    // -------------------------------------------------------------------------
    // ALPHA_EN is set only after the lock and with a target step of a quarter
    // code, so that scale and alpha often step in the same update. The
    // scoreboard and the adaptation checker judge every cycle. The test itself
    // checks only that alpha moved.
    task t_alpha_adapt();
      int unsigned word;
      int          previous;
      int          moves = 0;
      bit          locked;

      bring_up(0, 0.0, 1, 1);
      acquire("alpha_adapt acquisition", locked);
      if (!locked) return;

      env.write(ADDR_ADAPT_CTRL, adapt_ctrl(0, 1, 12, 2, 8));
      env.read(ADDR_ADAPT_TARGET, word);
      previous = take(word, 16, 8);
      for (int i = 0; i < 200; i++) begin
        env.run(100);
        env.read(ADDR_ADAPT_TARGET, word);
        if (take(word, 16, 8) != previous) moves++;
        previous = take(word, 16, 8);
      end
      tb_log::figure($sformatf("alpha_adapt: ADAPT_TARGET.ALPHA changed in %0d of 200 readings, last %0d",
                               moves, previous));
      if (moves == 0) tb_log::error("ADAPT_TARGET.ALPHA never moved with ALPHA_EN set");
    endtask

    // -------------------------------------------------------------------------
    // beta_bounds
    // -------------------------------------------------------------------------
    // BA is loaded only at the first cycle of MLSE mode, so each bound is
    // reached through a host relock with ADAPT_INIT.BETA at that end. BETA 127
    // loads 32,512, and with MU_TARGET 0 any step up from there clamps at
    // 32,767. BETA -128 loads -32,768 itself. Both loads are far from the beta
    // of the channel, so the lane is not required to lock after them.
    localparam int BETA_TOP    = 127;
    localparam int BETA_BOTTOM = -128;
    localparam int BETA_DWELL  = 20000;

    task relock_with_beta(int init_beta, int unsigned ctrl, string what);
      int unsigned word;
      int unsigned status;
      int          value;
      int          lowest;
      int          highest;
      bit          err;
      bit          seen = 0;
      longint      relock;
      longint      entry;

      env.write(ADDR_ADAPT_INIT, adapt_init(target_scale > 0 ? target_scale : scale, alpha,
                                            init_beta));
      env.write(ADDR_ADAPT_CTRL, ctrl);
      write_at(env.cycle + 4, ADDR_SEQ_CMD, 1, err);
      relock = env.apb.access_cycle;
      if (err) tb_log::error({what, ": SEQ_CMD write refused"});

      // Slicer mode clears BA
      run_until(relock + 10);
      env.read(ADDR_ADAPT_TARGET, word);
      if (take(word, BETA_LSB, 8) != 0)
        tb_log::error($sformatf("%s: ADAPT_TARGET.BETA %0d in slicer mode", what,
                                $signed(8'(take(word, BETA_LSB, 8)))));

      // MLSE mode again
      do begin
        env.read(tb_regs::STATUS, status);
        seen = (status & ST_PATH_MLSE) != 0;
      end while (!seen && env.cycle - relock < LOCK_LIMIT);
      if (!seen) begin
        tb_log::error($sformatf("%s: no MLSE mode within %0d cycles of the relock", what,
                                LOCK_LIMIT));
        return;
      end
      entry = env.apb.access_cycle;

      // beta read through the dwell
      env.read(ADDR_ADAPT_TARGET, word);
      value   = $signed(8'(take(word, BETA_LSB, 8)));
      lowest  = value;
      highest = value;
      while (env.cycle - entry < BETA_DWELL) begin
        env.run(200);
        env.read(ADDR_ADAPT_TARGET, word);
        value = $signed(8'(take(word, BETA_LSB, 8)));
        if (value < lowest) lowest = value;
        if (value > highest) highest = value;
      end
      tb_log::figure($sformatf("%s: MLSE mode %0d cycles after the relock, ADAPT_TARGET.BETA %0d to %0d/256 over %0d cycles, model beta %0d/256 at the end",
                               what, entry - relock, lowest, highest, BETA_DWELL,
                               tb_bt_target_beta()));
    endtask

    task t_beta_bounds();
      bit locked;

      if (!WIDE_BUILD) begin
        tb_log::error("beta_bounds needs the eight-state build");
        return;
      end
      bring_up(2, 0.0, 1, 1);
      acquire("beta_bounds acquisition", locked);
      if (!locked) return;

      relock_with_beta(BETA_TOP, RESET_ADAPT_CTRL & ~tb_field_mask("ADAPT_CTRL.MU_TARGET"),
                       "ADAPT_INIT.BETA 127");
      relock_with_beta(BETA_BOTTOM, RESET_ADAPT_CTRL, "ADAPT_INIT.BETA -128");
    endtask

    // -------------------------------------------------------------------------
    // dither_tie
    // -------------------------------------------------------------------------
    // MLSE_CFG.MARGIN at 0 marks every symbol reliable, so both low-margin
    // counts of every dither period are 0 and each decision is a tie, which
    // steps neither way. MU_TARGET 0 makes a decision step a whole code of
    // alpha, so a wrong step shows at the next ADAPT_TARGET read and in the
    // taps at once. The jittery profile is used because its alpha rests
    // near 60/256, well inside the clamps, where the short profile's rests
    // near 0 from its preset.
    localparam int DITHER_FIRST_DECISION = 1 + 4 + 256 + 4096 + 8 + 256 + 4096;
    localparam int DITHER_PERIOD         = 8 + 256 + 4096 + 8 + 256 + 4096;
    localparam int DITHER_DECISIONS      = 4;
    localparam int DITHER_OFFSET         = 4;

    task t_dither_tie();
      int unsigned word;
      int          centre;
      int          value;
      int          lowest;
      int          highest;
      int          readings = 0;
      longint      start;
      longint      length;
      longint      low_margin = 0;
      longint      vectors = 0;
      bit          locked;

      bring_up(2, 0.0, 1, 1);
      acquire("dither_tie acquisition", locked);
      if (!locked) return;

      // Margin 0, then dither with whole-code decisions
      env.read(tb_regs::MLSE_CFG, word);
      env.write(tb_regs::MLSE_CFG, word & ~tb_field_mask("MLSE_CFG.MARGIN"));
      env.write(tb_regs::UPDATE, APPLY);
      env.run(LANE_LATENCY + 4);
      env.write(ADDR_ADAPT_CTRL, (RESET_ADAPT_CTRL & ~tb_field_mask("ADAPT_CTRL.MU_TARGET")) |
                tb_field_mask("ADAPT_CTRL.DITHER"));
      start  = env.apb.access_cycle;
      length = DITHER_FIRST_DECISION + (DITHER_DECISIONS - 1) * DITHER_PERIOD + 512;

      // The error-sign steps can move alpha up to the write, so the centre is
      // read in the first settle phase, where alpha holds centre plus 4/256.
      env.run(100);
      env.read(ADDR_ADAPT_TARGET, word);
      centre  = take(word, 16, 8) - DITHER_OFFSET;
      lowest  = centre + DITHER_OFFSET;
      highest = lowest;
      if (centre < DITHER_OFFSET || centre > 255 - DITHER_OFFSET)
        tb_log::error($sformatf("alpha %0d/256 too near the clamp for the ramps", centre));

      // Low-margin flags and alpha through the decisions
      while (env.cycle - start < length) begin
        for (int i = 0; i < 500; i++) begin
          env.step();
          if (vif.late_valid && vif.late_mlse)
            for (int p = 0; p < 32 && p < LANES; p++) begin
              low_margin += !vif.late_rel[p];
            end
          vectors += vif.late_valid && vif.late_mlse;
        end
        env.read(ADDR_ADAPT_TARGET, word);
        value = take(word, 16, 8);
        if (value < lowest) lowest = value;
        if (value > highest) highest = value;
        readings++;
      end
      tb_log::figure($sformatf("dither_tie: alpha centre %0d/256, readings %0d to %0d/256 in %0d reads over %0d decisions, %0d low-margin flags in %0d MLSE vectors",
                               centre, lowest, highest, readings, DITHER_DECISIONS, low_margin,
                               vectors));

      // Ties only, so alpha stays within the ramps of its centre
      if (vectors == 0) tb_log::error("no MLSE vector on the late tap");
      if (low_margin != 0)
        tb_log::error($sformatf("%0d low-margin flags with MARGIN 0, no tie reached", low_margin));
      if (lowest < centre - DITHER_OFFSET || highest > centre + DITHER_OFFSET)
        tb_log::error($sformatf("alpha left %0d +/- %0d/256 over tied decisions (%0d to %0d)",
                                centre, DITHER_OFFSET, lowest, highest));
      check_still_locked("after the dither run");
    endtask

    // -------------------------------------------------------------------------
    // host_relock
    // -------------------------------------------------------------------------
    // The shadow set turns the FFE to a 1 + 0.5D target, which matches the
    // level table the sequencer loads with ADAPT_INIT.ALPHA at 128. It is
    // scaled by 2/3 with ADAPT_INIT.SCALE, because the top level 4.5 L of the
    // design scale would pass the 10-bit range of y. The eight-state build
    // adds 0.25D^2 and ADAPT_INIT.BETA at 64.
    task check_after_lock(string what);
      int unsigned status;
      int          count;
      int          source;
      int unsigned target;
      read_coef_status(count, source);
      env.read(tb_regs::STATUS, status);
      env.read(ADDR_ADAPT_TARGET, target);
      if (source != 2)
        tb_log::error($sformatf("%s: LAST_SOURCE %0d, expected the sequencer shadow commit", what,
                                source));
      if (!(status & ST_PATH_MLSE)) tb_log::error({what, ": path not on the MLSE"});
      if (take(target, 16, 8) != alpha)
        tb_log::error($sformatf("%s: ADAPT_TARGET.ALPHA %0d, expected %0d", what,
                                take(target, 16, 8), alpha));
      if (WIDE_BUILD && take(target, BETA_LSB, 8) != (beta & 'hff))
        tb_log::error($sformatf("%s: ADAPT_TARGET.BETA %0d, expected %0d", what,
                                $signed(8'(take(target, BETA_LSB, 8))), beta));
      check_bank(shadow, shadow_cursor, what);
    endtask

    task t_host_relock();
      bit          locked;
      bit          err;
      int          count;
      int          source;
      int unsigned target;
      int          state;
      int          cause;
      int          bin_index;
      longint      relock;
      int          channel_coef[TAPS];
      int          channel_scale;
      string       set_name = WIDE_BUILD ? "1 + 0.5D + 0.25D^2" : "1 + 0.5D";

      this.adapt_owner = 0;
      this.mlse        = 1;
      open(0, point(0), 0.0);
      reset_lane(0);
      cold_start();
      design_set(CURSOR, channel_coef, channel_scale);
      if (WIDE_BUILD) begin
        // 1 + 0.5D + 0.25D^2, whose top level 5.25 L takes a scale of 4/7
        for (int k = 0; k < TAPS; k++)
          shadow[k] = int'((4.0 * channel_coef[k] + (k > 0 ? 2.0 * channel_coef[k-1] : 0.0) +
                            (k > 1 ? channel_coef[k-2] : 0.0)) / 7.0);
        beta         = 64;
        target_scale = int'(4.0 * channel_scale / 7.0);
      end else begin
        for (int k = 0; k < TAPS; k++)
          shadow[k] = int'((2.0 * channel_coef[k] + (k > 0 ? channel_coef[k-1] : 0)) / 3.0);
        beta         = 0;
        target_scale = int'(2.0 * channel_scale / 3.0);
      end
      foreach (shadow[k])
        if (shadow[k] > 511 || shadow[k] < -512) tb_log::error({set_name, " tap out of range"});
      alpha        = 128;
      program_host();
      acquire("host_relock first acquisition", locked);
      if (!locked) return;
      check_after_lock("first lock");
      measure_data(200000, {set_name, " set"}, 1.0e-3);

      write_at(env.cycle + 4, ADDR_SEQ_CMD, 1, err);
      relock = env.apb.access_cycle;
      run_until(relock + 10);
      read_coef_status(count, source);
      read_status(state, cause, bin_index);
      env.read(ADDR_ADAPT_TARGET, target);
      if (source != 1) tb_log::error($sformatf("LAST_SOURCE %0d after the relock, expected 1", source));
      if (cause != CAUSE_HOST) tb_log::error($sformatf("relock cause %0d, expected 5", cause));
      if (take(target, 16, 8) != 0) tb_log::error("ADAPT_TARGET.ALPHA not 0 in slicer mode");
      if (take(target, BETA_LSB, 8) != 0) tb_log::error("ADAPT_TARGET.BETA not 0 in slicer mode");
      check_bank(preset, preset_cursor, "acquisition start");

      wait_lock(LOCK_LIMIT, relock, "host_relock second acquisition", locked);
      if (!locked) return;
      tb_log::figure($sformatf("lock cycle %0d after the relock", lock_cycle - relock));
      check_after_lock("second lock");
      measure_data(200000, {set_name, " set after the relock"}, 1.0e-3);
    endtask

    // -------------------------------------------------------------------------
    // Fast sequencer on the ideal channel
    // -------------------------------------------------------------------------
    // Every flag is made unreliable (slicer margin 511, MLSE margin 2047) and
    // DRIFT is at its top, so a window is good exactly when THRESH is large
    // and bad when it is 0.
    localparam int FAST_WIN = 4;

    task bring_up_fast(int dwell, int lock_good, int train, int mlse_windows);
      adapt_owner = 0;
      mlse        = 1;
      open(3, -1.0, 0.0);
      tb_loops_set_phase(0.0);
      reset_lane(1);
      foreach (preset[k]) preset[k] = 0;
      preset[0]     = 256;
      preset_cursor = 0;
      own_preset    = 1;
      shadow        = preset;
      shadow_cursor = 0;
      scale         = 128;
      alpha         = 0;
      program_host();
      env.write(tb_regs::SLICER_CFG, tb_regs::field("SLICER_CFG.SCALE", scale) |
                tb_regs::field("SLICER_CFG.MARGIN", 511));
      env.write(tb_regs::MLSE_CFG, tb_regs::field("MLSE_CFG.MARGIN", 2047) |
                tb_regs::field("MLSE_CFG.SHIFT", 3));
      env.write(tb_regs::UPDATE, APPLY);
      env.write(tb_regs::LOS_TIME, tb_regs::field("LOS_TIME.WIN_LOG2", 4) |
                tb_regs::field("LOS_TIME.ASSERT_COUNT", 1) |
                tb_regs::field("LOS_TIME.RELEASE_COUNT", 1));
      fast_config(dwell, lock_good, train, mlse_windows, 'hffff);
    endtask

    task fast_config(int dwell, int lock_good, int train, int mlse_windows, int thresh,
                     int bin_count = 2, int timeout = 16, int lol = 1);
      env.write(ADDR_SEQ_LOCK, seq_lock(FAST_WIN, thresh, 255));
      env.write(ADDR_SEQ_FREQ, seq_freq(0, bin_count));
      env.write(ADDR_SEQ_TIME, seq_time(dwell, lock_good, train, mlse_windows));
      env.write(ADDR_SEQ_LIMIT, seq_limit(timeout, lol));
    endtask

    task set_thresh(int thresh);
      env.write(ADDR_SEQ_LOCK, seq_lock(FAST_WIN, thresh, 255));
    endtask

    // Waits for the next relock and checks its cause, then makes every
    // window good again so no second relock follows
    task expect_relock(int cause_expected, int unsigned relocks_before, longint limit,
                       string what);
      int          state;
      int          cause;
      int          bin_index;
      int unsigned relocks;
      int unsigned irq_status;
      longint      start = env.cycle;
      do begin
        read_relocks(relocks);
      end while (relocks == relocks_before && env.cycle - start < limit);
      set_thresh('hffff);
      read_status(state, cause, bin_index);
      read_relocks(relocks);
      env.read(tb_regs::IRQ_STATUS, irq_status);
      tb_log::info($sformatf("%s: cause %0d, state %s, bin %0d, %0d relocks", what, cause,
                             state_name(state), bin_index, relocks));
      if (cause != cause_expected)
        tb_log::error($sformatf("%s: SEQ_STATUS.CAUSE %0d, expected %0d", what, cause,
                                cause_expected));
      if (relocks != relocks_before + 1)
        tb_log::error($sformatf("%s: SEQ_RELOCKS %0d, expected %0d", what, relocks,
                                relocks_before + 1));
      if (!(irq_status & IRQ_RELOCK_MASK)) tb_log::error({what, ": IRQ_STATUS.RELOCK not set"});
      else if (irq_enabled && !vif.irq) tb_log::error({what, ": irq low with RELOCK enabled"});
      env.write(tb_regs::IRQ_STATUS, IRQ_RELOCK_MASK);
    endtask

    // -------------------------------------------------------------------------
    // seq_timeouts
    // -------------------------------------------------------------------------
    task t_seq_timeouts();
      int unsigned relocks;
      int          state;
      int          cause;
      int          bin_index;
      bit          seen;
      bit          err;
      int          window = 1 << 4;
      longint      cut;
      longint      assert_cycle;

      bring_up_fast(1, 1, 8, 8);
      env.write(tb_regs::IRQ_ENABLE, IRQ_RELOCK_MASK);
      irq_enabled = 1;

      // Command while disabled
      env.write(ADDR_SEQ_CMD, 1);
      env.run(4);
      read_relocks(relocks);
      read_status(state, cause, bin_index);
      if (relocks != 0 || state != SEQ_DISABLED)
        tb_log::error("SEQ_CMD.RELOCK acted while the sequencer was disabled");

      // Search exhausted
      set_thresh(0);
      enable_lane();
      expect_relock(CAUSE_SEARCH, 0, 1000, "impossible lock threshold");

      // Phase lock timeout: more good windows needed than the timeout allows
      fast_config(1, 3, 8, 8, 'hffff, 2, 2);
      read_relocks(relocks);
      env.write(ADDR_SEQ_CMD, 1);
      expect_relock(CAUSE_HOST, relocks, 100, "command");
      read_relocks(relocks);
      expect_relock(CAUSE_TIMEOUT, relocks, 1000, "phase lock timeout");
      fast_config(1, 1, 8, 8, 'hffff, 2, 16);

      // Training timeout
      wait_state(SEQ_TRAIN, 1000, "training", seen);
      read_relocks(relocks);
      set_thresh(0);
      expect_relock(CAUSE_TIMEOUT, relocks, 1000, "training timeout");

      // MLSE enable timeout
      wait_state(SEQ_MLSE_ENABLE, 2000, "MLSE enable", seen);
      read_relocks(relocks);
      set_thresh(0);
      expect_relock(CAUSE_TIMEOUT, relocks, 1000, "MLSE enable timeout");

      // Loss of lock
      wait_state(SEQ_LOCKED, 2000, "locked", seen);
      read_relocks(relocks);
      set_thresh(0);
      expect_relock(CAUSE_LOL, relocks, 1000, "loss of lock");

      // Loss of signal, held, then back to lock
      wait_state(SEQ_LOCKED, 2000, "locked", seen);
      read_relocks(relocks);
      tb_chan_set_los(1);
      expect_relock(CAUSE_LOS, relocks, 1000, "loss of signal");
      env.run(200);
      read_status(state, cause, bin_index);
      if (state != SEQ_WAIT_SIGNAL) tb_log::error("sequencer left wait for signal during LOS");
      tb_chan_set_los(0);
      wait_state(SEQ_LOCKED, 2000, "locked after LOS", seen);

      // Command and loss of signal in one cycle make one relock of cause 1
      read_relocks(relocks);
      env.wait_apb();
      cut = release_cycle + ((env.cycle + 4 - release_cycle + window - 1) / window) * window;
      assert_cycle = cut + window + 8;
      run_until(cut);
      tb_chan_set_los(1);
      write_at(assert_cycle, ADDR_SEQ_CMD, 1, err);
      expect_relock(CAUSE_LOS, relocks, 100, "command in the cycle LOS asserts");
      tb_chan_set_los(0);
      wait_state(SEQ_LOCKED, 2000, "locked at the end", seen);
    endtask

    // -------------------------------------------------------------------------
    // seq_limits
    // -------------------------------------------------------------------------
    // Every setting below its floor or above its reach, and training straight
    // to lock with the MLSE left off. The model follows every cycle.
    task t_seq_limits();
      bit seen;

      bring_up_fast(0, 0, 0, 0);
      mlse = 0;
      env.write(ADDR_SEQ_CTRL, seq_ctrl(1, 0));
      env.write(ADDR_SEQ_LOCK, seq_lock(0, 'hffff, 255));
      env.write(ADDR_SEQ_FREQ, seq_freq(0, 0));
      env.write(ADDR_SEQ_LIMIT, seq_limit(0, 0));
      env.write(ADDR_CDR_CTRL, cdr_ctrl(0, 7, max_step));
      enable_lane();
      wait_state(SEQ_LOCKED, 5000, "lock with the MLSE off", seen);
      env.run(1000);
      wait_state(SEQ_LOCKED, 100, "still locked", seen);

      // Search bins far beyond the integrator range with the loop gains at
      // their largest, and no window ever good
      set_thresh(0);
      env.write(ADDR_CDR_GAIN, cdr_gain(0, 0, 0, 0));
      env.write(ADDR_SEQ_FREQ, seq_freq('hffff, 15));
      env.write(ADDR_SEQ_CMD, 1);
      env.run(4000);

      // Every window good again, with a frequency offset far beyond the
      // search range, tracked at those gains
      tb_loops_set_ppm(5000.0);
      set_thresh('hffff);
      env.write(ADDR_SEQ_CMD, 1);
      env.run(4000);
    endtask

    // -------------------------------------------------------------------------
    // cdr_limits
    // -------------------------------------------------------------------------
    localparam int FREQ_RAIL_HIGH = 32767;
    localparam int FREQ_RAIL_LOW  = -32768;
    localparam int OFFSET_HIGH    = 32767;
    localparam int OFFSET_LOW     = -32768;

    function automatic int signed16(int unsigned word);
      return int'(signed'(word[15:0]));
    endfunction

    // While the step is clamped, every update moves pi_code by exactly
    // MAX_STEP codes in the direction of the offset
    task check_clamped_steps(int direction, int cycles, string what);
      int last;
      int moves = 0;
      env.wait_apb();
      last = int'(vif.pi_code);
      repeat (cycles) begin
        int code;
        env.step();
        code = int'(vif.pi_code);
        if (code != last) begin
          int expected = (last + direction * max_step) & ((1 << PI_W) - 1);
          moves++;
          if (code != expected)
            tb_log::error($sformatf("%s: pi_code moved from %0d to %0d, clamped step gives %0d",
                                    what, last, code, expected));
        end
        last = code;
      end
      tb_log::info($sformatf("%s: %0d clamped moves in %0d cycles", what, moves, cycles));
      if (moves < cycles / 16 - 1)
        tb_log::error($sformatf("%s: only %0d moves of pi_code in %0d cycles", what, moves,
                                cycles));
    endtask

    task check_freq_rail(int rail, string what);
      int unsigned word;
      env.read(ADDR_CDR_FREQ, word);
      if (signed16(word) != rail)
        tb_log::error($sformatf("%s: CDR_FREQ %0d, rail %0d (model %0d)", what, signed16(word),
                                rail, tb_bt_cdr_freq()));
    endtask

    // The fast sequencer on the design channel of profile 0. Sixteen times
    // the offset alone stays within the range of P, so the detector has to
    // add to it, and on the ideal channel its sum is too small to do so.
    task bring_up_fast_design(int dwell, int lock_good, int train, int mlse_windows);
      adapt_owner = 0;
      mlse        = 1;
      open(0, point(0), 0.0);
      reset_lane(1);
      design_set(CURSOR, preset, scale);
      preset_cursor = CURSOR;
      own_preset    = 1;
      shadow        = preset;
      shadow_cursor = CURSOR;
      alpha         = 0;
      program_host();
      env.write(tb_regs::SLICER_CFG, tb_regs::field("SLICER_CFG.SCALE", scale) |
                tb_regs::field("SLICER_CFG.MARGIN", 511));
      env.write(tb_regs::MLSE_CFG, tb_regs::field("MLSE_CFG.MARGIN", 2047) |
                tb_regs::field("MLSE_CFG.SHIFT", 3));
      env.write(tb_regs::UPDATE, APPLY);
      fast_config(dwell, lock_good, train, mlse_windows, 'hffff);
    endtask

    // The detector offset at either end of its range, with every gain shift
    // 0 and 16 cycles per update, drives S past the range of P and F to a
    // rail at the first update, and P + N F' far beyond 4096 MAX_STEP.
    // Going straight from one sign to the other takes F from rail to rail.
    task t_cdr_limits();
      int          offsets[2] = '{OFFSET_HIGH, OFFSET_LOW};
      int          rails[2] = '{FREQ_RAIL_HIGH, FREQ_RAIL_LOW};
      int unsigned gains;
      int unsigned word;
      int unsigned relocks;
      bit          seen;

      // Lock on the design channel
      max_step = 63;
      bring_up_fast_design(4, 4, 4, 4);
      env.write(ADDR_CDR_CTRL, cdr_ctrl(0, 4, max_step));
      enable_lane();
      wait_state(SEQ_LOCKED, 5000, "lock before the offsets", seen);
      if (!seen) return;
      env.read(ADDR_CDR_GAIN, gains);
      env.write(ADDR_CDR_GAIN, cdr_gain(0, 0, 0, 0));

      // Both rails
      foreach (offsets[i]) begin
        string what = $sformatf("CDR_OFFSET %0d", offsets[i]);
        env.write(ADDR_CDR_OFFSET, offsets[i] & 'hffff);
        env.run(64);
        check_freq_rail(rails[i], what);
        check_clamped_steps(offsets[i] > 0 ? 1 : -1, 640, what);
        check_freq_rail(rails[i], {what, ", held"});
      end

      // Freeze on the low rail holds F and PH
      env.write(ADDR_CDR_CTRL, cdr_ctrl(1, 4, max_step));
      env.run(64);
      env.read(ADDR_CDR_PHASE, word);
      check_freq_rail(FREQ_RAIL_LOW, "frozen");
      env.run(256);
      env.read_check(ADDR_CDR_PHASE, word, "CDR_PHASE frozen at the rail");
      check_freq_rail(FREQ_RAIL_LOW, "frozen, held");
      env.write(ADDR_CDR_CTRL, cdr_ctrl(0, 4, max_step));
      check_clamped_steps(-1, 320, "unfrozen");

      // Release through a relock at the usual gains
      env.write(ADDR_CDR_OFFSET, 0);
      env.write(ADDR_CDR_GAIN, gains);
      env.write(ADDR_CDR_CTRL, cdr_ctrl(0, 2, max_step));
      env.write(ADDR_SEQ_CMD, 1);
      wait_state(SEQ_LOCKED, 5000, "lock after the offsets", seen);
      if (!seen) return;
      env.run(2000);
      wait_state(SEQ_LOCKED, 100, "still locked", seen);
      env.read(ADDR_CDR_FREQ, word);
      read_relocks(relocks);
      tb_log::info($sformatf("released: CDR_FREQ %0d, %0d relocks", signed16(word), relocks));
      if (signed16(word) == FREQ_RAIL_HIGH || signed16(word) == FREQ_RAIL_LOW)
        tb_log::error($sformatf("CDR_FREQ %0d still on a rail after the release",
                                signed16(word)));
    endtask

    // -------------------------------------------------------------------------
    // seq_resets
    // -------------------------------------------------------------------------
    task check_loop_resets();
      int          addrs[$] = '{ADDR_CDR_CTRL, ADDR_CDR_GAIN, ADDR_CDR_OFFSET, ADDR_ADAPT_CTRL,
                                ADDR_ADAPT_INIT, ADDR_SEQ_CTRL, ADDR_SEQ_LOCK, ADDR_SEQ_FREQ,
                                ADDR_SEQ_TIME, ADDR_SEQ_LIMIT, ADDR_CDR_PHASE, ADDR_SEQ_CMD};
      int unsigned values[$] = '{RESET_CDR_CTRL, RESET_CDR_GAIN, 0, RESET_ADAPT_CTRL,
                                 RESET_ADAPT_INIT, RESET_SEQ_CTRL, RESET_SEQ_LOCK, RESET_SEQ_FREQ,
                                 RESET_SEQ_TIME, RESET_SEQ_LIMIT, 0, 0};
      foreach (addrs[i])
        env.read_check(addrs[i], values[i], $sformatf("reset value at 0x%03h", addrs[i]));
    endtask

    // Ends the reset with a transfer whose access phase is the first cycle
    // after it
    task end_reset_with(bit lane, int addr, output int unsigned data);
      env.run(3);
      env.apb.start(0, addr, 0, 0);
      env.step();
      if (lane) env.rst_n = 1;
      else env.presetn = 1;
      env.step();
      if (env.apb.done !== 1 || env.apb.access_cycle != env.cycle - 1)
        tb_log::error("access in the first cycle after the reset did not complete");
      else if (env.apb.err) tb_log::error("access in the first cycle after the reset refused");
      data = env.apb.rdata;
      env.wait_apb();
    endtask

    // A relock first, unless the target is locked
    task reach(int state, output bit seen);
      if (state == SEQ_WAIT_SIGNAL) tb_chan_set_los(1);
      if (state != SEQ_LOCKED) env.write(ADDR_SEQ_CMD, 1);
      wait_state(state, 3000, {"reaching ", state_name(state)}, seen);
    endtask

    task t_seq_resets();
      string       reset_name[2] = '{"presetn", "rst_n"};
      int unsigned data;
      int unsigned relocks;
      int unsigned kept;
      int          state;
      int          cause;
      int          bin_index;
      bit          seen;
      bit          first = 1;

      bring_up_fast(4, 4, 4, 4);
      enable_lane();
      for (int target = SEQ_WAIT_SIGNAL; target <= SEQ_LOCKED; target++) begin
        for (int lane = 1; lane >= 0; lane--) begin
          reach(target, seen);
          if (!seen) continue;
          read_relocks(kept);
          read_status(state, cause, bin_index);
          tb_log::info($sformatf("%s alone in %s", reset_name[lane], state_name(target)));
          env.watch_pi = 0;
          tb_chan_set_los(0);

          if (lane) begin
            env.rst_n = 0;
            end_reset_with(1, ADDR_SEQ_RELOCKS, data);
            if (data != 0) tb_log::error($sformatf("SEQ_RELOCKS %0d after rst_n", data));
            env.run(2);
            read_status(state, cause, bin_index);
            if (cause != CAUSE_NONE) tb_log::error("relock cause kept through rst_n");
            check_field(ADDR_ADAPT_UPDATES, 0, 32, 0, "ADAPT_UPDATES after rst_n");
            env.pi_last  = -1;
            env.watch_pi = 1;
            wait_state(SEQ_LOCKED, 3000, "lock after rst_n", seen);
          end else begin
            env.presetn = 0;
            end_reset_with(0, ADDR_SEQ_CTRL, data);
            if (data != RESET_SEQ_CTRL)
              tb_log::error($sformatf("SEQ_CTRL 0x%08h after presetn", data));
            if (first) check_loop_resets();
            first = 0;
            read_relocks(relocks);
            read_status(state, cause, bin_index);
            if (relocks != kept) tb_log::error("SEQ_RELOCKS not kept through presetn");
            if (state != SEQ_DISABLED)
              tb_log::error($sformatf("sequencer in %s after presetn", state_name(state)));
            if (vif.pi_code != 0) tb_log::error("pi_code not 0 after presetn");

            // The host sets the lane up again
            program_host();
            env.write(tb_regs::SLICER_CFG, tb_regs::field("SLICER_CFG.SCALE", scale) |
                      tb_regs::field("SLICER_CFG.MARGIN", 511));
            env.write(tb_regs::MLSE_CFG, tb_regs::field("MLSE_CFG.MARGIN", 2047) |
                      tb_regs::field("MLSE_CFG.SHIFT", 3));
            env.write(tb_regs::UPDATE, APPLY);
            env.write(tb_regs::LOS_TIME, tb_regs::field("LOS_TIME.WIN_LOG2", 4) |
                      tb_regs::field("LOS_TIME.ASSERT_COUNT", 1) |
                      tb_regs::field("LOS_TIME.RELEASE_COUNT", 1));
            fast_config(4, 4, 4, 4, 'hffff);
            enable_lane();
            wait_state(SEQ_LOCKED, 3000, "lock after presetn", seen);
          end
        end
      end
    endtask

    // -------------------------------------------------------------------------
    // throughput_relock
    // -------------------------------------------------------------------------
    // Noiseless channel: every beat names its vector, so order, holes and
    // bubbles are checked without the model. Preset and shadow are unit main
    // taps at other cursors, so the banks change at every relock and MLSE
    // enable while the decisions stay exact. Side taps are left out because
    // they would bias the detector and move the sampling phase.
    function void unit_set(int cursor, output int coef[TAPS]);
      foreach (coef[k]) coef[k] = 0;
      coef[cursor] = 256;
    endfunction

    task t_throughput_relock();
      longint start;
      longint first_vector;
      longint count;
      int     relocks = 0;
      bit     seen;

      adapt_owner = 0;
      mlse        = 1;
      open(3, -1.0, 0.0);
      tb_loops_set_phase(0.0);
      reset_lane(0);
      unit_set(12, preset);
      unit_set(5, shadow);
      preset_cursor = 12;
      own_preset    = 1;
      shadow_cursor = 5;
      scale         = 128;
      alpha         = 0;
      program_host();
      env.write(ADDR_SEQ_LOCK, seq_lock(5, 819));
      env.write(ADDR_SEQ_TIME, seq_time(2, 2, 4, 2));
      env.tracker.enabled = 1;
      env.run(LANE_LATENCY + 4);
      enable_lane();
      env.run(LANE_LATENCY + 8);

      env.watch_flow = 1;
      start          = env.cycle;
      first_vector   = env.tracker.last_vector;
      wait_state(SEQ_LOCKED, 5000, "first lock", seen);
      repeat (8) begin
        env.run(tb_rand_range(1, 400));
        env.write(ADDR_SEQ_CMD, 1);
        relocks++;
        if (tb_rand_chance(50)) wait_state(SEQ_LOCKED, 5000, "lock after a relock", seen);
      end
      wait_state(SEQ_LOCKED, 5000, "lock at the end", seen);
      env.run(200);
      env.watch_flow = 0;

      count = env.tracker.last_vector - first_vector;
      tb_log::figure($sformatf("throughput_relock: %0d relocks, %0d beats in %0d cycles with tready high, %.2f symbols per cycle",
                               relocks, env.flow_beats, env.flow_cycles,
                               real'(env.flow_beats) * LANES / real'(env.flow_cycles)));
      if (env.flow_beats != env.flow_cycles)
        tb_log::error($sformatf("%0d beats in %0d cycles", env.flow_beats, env.flow_cycles));
      if (count != env.flow_beats)
        tb_log::error($sformatf("vectors advanced by %0d over %0d beats", count, env.flow_beats));
      if (env.tracker.holes != 0)
        tb_log::error($sformatf("%0d vectors missing from the stream", env.tracker.holes));
      if (env.tracker.beats < 1000) tb_log::error("too few beats tracked");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // BER in MLSE mode with the loops running
  // ---------------------------------------------------------------------------
  // The float receiver samples at the lane's own phase but keeps its FFE
  // designed at code 0, so its BER no longer sits on the SNR point and the
  // band of the plain BER test is widened here. The lane keeps the level
  // table its own estimator learns, and alpha and the taps stay with the
  // adaptation engine through the measurement.
  //
  // The cold-start preset keeps the scale near 64 on every profile. The
  // branch metric clips |y - T| at 127, and with a larger scale the MLSE
  // loses more to the clip than a first post-cursor gains.
  //
  // Alpha moves by at most 1/64 code a cycle and takes about 100,000 cycles
  // from 0 to its rest point on the long profile. The run waits SETTLE_CYCLES
  // after lock before the training segment and the window, so the figure is
  // the settled lane and not the transient.
  //
  // The requirement is judged against the model BER of the points file,
  // measured at code 0 on 6x10^6 symbols of its own. The float receiver on
  // the lane's samples stays as a second check.
  class tb_loops_ber extends tb_ber_test;
    localparam int  SETTLE_CYCLES     = 120000;
    localparam real REQUIREMENT_RATIO = 1.5;

    tb_loops loops;

    function new(tb_env env);
      super.new(env);
      loops      = new(env);
      model_low  = 1.0e-5;
      model_high = 1.0e-3;
    endfunction

    virtual task bring_up(int unsigned seed);
      bit locked;
      loops.bring_up(profile, 0.0, 1, 1);
      loops.acquire($sformatf("ber_loops profile %0d", profile), locked);
      scale = loops.scale;

      env.run(SETTLE_CYCLES);
      loops.check_still_locked("after the settling time");
      tb_log::figure($sformatf("ber_loops profile %0d: alpha %0d/256 after %0d settling cycles",
                               profile, tb_bt_target_alpha(), SETTLE_CYCLES));
      if (WIDE_BUILD)
        tb_log::figure($sformatf("ber_loops profile %0d: beta %0d/256 after %0d settling cycles",
                                 profile, tb_bt_target_beta(), SETTLE_CYCLES));
      env.sb.restart_data();
      env.sb.data_centred = 1;
      env.run(LANE_LATENCY + 4);
      env.sb.check_data = 1;
      for (int i = 0; i < 4 * LANE_LATENCY && !env.sb.data_aligned; i++) env.step();
      if (!env.sb.data_aligned) tb_log::error("decoded data never aligned with the transmitter");
      delta = env.sb.data_delta;
    endtask

    virtual task load_levels();
      tb_log::info("level table left to the lane's estimator");
    endtask

    virtual function longint first_symbol(longint vector);
      if (!env.adc.chan_vector.exists(vector)) return -1;
      return env.adc.chan_vector[vector] * LANES + delta +
          longint'($floor(env.adc.symbol_phase[vector] - env.sb.data_centre + 0.5));
    endfunction

    task run_loops(int profile);
      real ratio;
      real samples_ratio;

      run(profile);
      loops.check_still_locked("after the BER run");
      tb_log::figure($sformatf("ber_loops profile %0d: alpha %0d/256 after the run (model %.4f), scale %0d",
                               profile, tb_bt_target_alpha(), alpha, tb_bt_target_scale()));
      if (WIDE_BUILD)
        tb_log::figure($sformatf("ber_loops profile %0d: beta %0d/256 after the run (model %.4f)",
                                 profile, tb_bt_target_beta(), beta));

      // Requirement against the model at its BER point
      ratio         = point_ber > 0.0 ? measured_ber / point_ber : 0.0;
      samples_ratio = samples_ber > 0.0 ? measured_ber / samples_ber : 0.0;
      $display("SUMMARY ber_loops profile %0d %s: lane BER %.3e over %0d symbols, model at its point %.3e, ratio %.2f (limit %.1f), model on the lane's samples %.3e, ratio %.2f",
               profile, tb_chan_name(profile), measured_ber, counted_symbols, point_ber, ratio,
               REQUIREMENT_RATIO, samples_ber, samples_ratio);
      if (point_ber <= 0.0)
        tb_log::error($sformatf("no model BER for profile %0d in %s", profile, points_file));
      else if (measured_ber > REQUIREMENT_RATIO * point_ber)
        tb_log::error($sformatf("lane BER %.3e above %.1f times the model's %.3e at its point, ratio %.2f",
                                measured_ber, REQUIREMENT_RATIO, point_ber, ratio));
    endtask
  endclass

endpackage
