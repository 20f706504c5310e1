// =============================================================================
// tb_cal_pkg.sv : lane tests of the TI-ADC calibration
// =============================================================================

`timescale 1ns / 10ps

package tb_cal_pkg;

  import dm_pkg::*;
  import tb_lane_pkg::*;
  import tb_ber_pkg::*;
  import tb_loops_pkg::*;

  // ---------------------------------------------------------------------------
  // DPI: calibration period and the ideal-ADC receiver input
  // ---------------------------------------------------------------------------
  import "DPI-C" function int tb_bt_cal_period();
  import "DPI-C" function int unsigned tb_bt_cal_updates();
  import "DPI-C" function int tb_float_ideal_adc(input int on);

  typedef class tb_cal_ber;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int  STEP_ACQUIRE  = 4;
  localparam int  CAL_PROCESS   = 72;
  localparam int  READ_SETTLE   = 12;
  localparam int  TEST_WIN_LOG2 = 8;
  localparam int  LOCK_WIN_LOG2 = 10;
  localparam real BER_RATIO     = 2.0;

  // Convergence per profile. The cycles, limits, DECIDED and WIN_LOG2 are
  // those of the datasheet. The split into acquisition and tracking periods
  // is not given there and follows the unit test.
  typedef struct {
    bit     decided;
    int     win_log2;
    int     acquire_periods;
    int     track_step;
    real    offset_limit;  // LSB at the corrected sample
    real    gain_limit;    // percent of the mean slice
    real    skew_limit;    // 1/1024 UI against the mean slice
    longint cycles;
  } cal_row_t;

  function automatic cal_row_t cal_row(int profile);
    cal_row_t row;
    case (profile)
      1:       row = '{0, 15, 16, 2, 1.0, 1.0, 10.0, 1314000};
      default: row = '{1, 12, 30, 1, 1.0, 1.0, 4.0, 292000};
    endcase
    return row;
  endfunction

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------
  function automatic int unsigned cal_ctrl(bit enable, int win_log2, int step, bit decided = 1,
                                           bit freeze = 0);
    return tb_regs::field("CAL_CTRL.ENABLE", enable) | tb_regs::field("CAL_CTRL.FREEZE", freeze) |
        tb_regs::field("CAL_CTRL.OFFSET_EN") | tb_regs::field("CAL_CTRL.GAIN_EN") |
        tb_regs::field("CAL_CTRL.SKEW_EN") | tb_regs::field("CAL_CTRL.DECIDED", decided) |
        tb_regs::field("CAL_CTRL.WIN_LOG2", win_log2) |
        tb_regs::field("CAL_CTRL.OFFSET_STEP", step) |
        tb_regs::field("CAL_CTRL.GAIN_STEP", step) | tb_regs::field("CAL_CTRL.TRIM_STEP", step);
  endfunction

  typedef struct {
    int offset;
    int gain;
    int trim;
  } cal_value_t;

  function automatic int unsigned slice_word(cal_value_t value, bit manual = 0);
    return tb_regs::field("CAL_SLICE.OFFSET", value.offset & 'hff) |
        tb_regs::field("CAL_SLICE.TRIM", value.trim & 'h3f) |
        tb_regs::field("CAL_SLICE.GAIN", value.gain) | tb_regs::field("CAL_SLICE.MANUAL", manual);
  endfunction

  // CAL_VALUE and CAL_SLICE share their field positions
  function automatic cal_value_t value_of(int unsigned word);
    cal_value_t value;
    value.offset = int'(signed'(8'(tb_regs::get("CAL_SLICE.OFFSET", word))));
    value.trim   = int'(signed'(6'(tb_regs::get("CAL_SLICE.TRIM", word))));
    value.gain   = int'(tb_regs::get("CAL_SLICE.GAIN", word));
    return value;
  endfunction

  function automatic bit same(cal_value_t a, cal_value_t b);
    return a.offset == b.offset && a.gain == b.gain && a.trim == b.trim;
  endfunction

  function automatic int magnitude(int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic real real_magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic string value_text(cal_value_t value);
    return $sformatf("offset %0d gain %0d trim %0d", value.offset, value.gain, value.trim);
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  class tb_cal;
    tb_env        env;
    lane_vif_t    vif;
    string        test;
    int unsigned  seed;
    int unsigned  ST_LOS;

    // Calibration ports as read through CAL_VALUE
    cal_value_t   values[SLICES];

    function new(tb_env env);
      this.env = env;
      vif      = env.vif;
      seed     = 1;
      void'($value$plusargs("SEED=%d", seed));
      ST_LOS = tb_field_mask("STATUS.LOS");
    endfunction

    // -------------------------------------------------------------------------
    // Entry
    // -------------------------------------------------------------------------
    task run(string test);
      this.test = test;
      case (test)
        "cal_conv_p0":         t_conv(0);
        "cal_conv_p1":         t_conv(1);
        "cal_conv_p2":         t_conv(2);
        "cal_sat_slice":       t_sat_slice();
        "cal_sat_rail":        t_sat_rail();
        "cal_los":             t_los();
        "cal_override_freeze": t_override_freeze();
        default:               tb_log::error($sformatf("unknown test '%s'", test));
      endcase
      env.watch_pi = 0;
    endtask

    // -------------------------------------------------------------------------
    // Periods and reads
    // -------------------------------------------------------------------------
    // The model's period counter marks the update edges. Reads wait a few
    // cycles after an edge, since status registers may lag their event.
    task wait_edges(int count);
      env.wait_apb();
      repeat (count) begin
        do env.step(); while (tb_bt_cal_period() != 0);
      end
      env.run(READ_SETTLE);
    endtask

    task read_values();
      int unsigned word;
      for (int s = 0; s < SLICES; s++) begin
        env.read(tb_regs::CAL_VALUE + 4 * s, word);
        values[s] = value_of(word);
      end
    endtask

    task read_updates(output int unsigned count);
      env.read(tb_regs::CAL_UPDATES, count);
    endtask

    task read_saturated(output int unsigned slices);
      env.read(tb_regs::CAL_SATURATED, slices);
    endtask

    task read_level(output int level);
      int unsigned word;
      env.read(tb_regs::CAL_STATUS, word);
      level = int'(tb_regs::get("CAL_STATUS.LEVEL", word));
    endtask

    // A stuck slice counts as a hit only if its corrected code reaches
    // CAL_SAT.LEVEL, so the slice and the rail are chosen where it clearly
    // does with the present corrections
    task stick(output int slice);
      int unsigned word;
      int          level;
      int          candidates[$];
      int          modes[$];
      int          pick;

      env.read(tb_regs::CAL_SAT, word);
      level = int'(tb_regs::get("CAL_SAT.LEVEL", word));
      for (int s = 0; s < SLICES; s++) begin
        int high = ((2 * 127 + values[s].offset) * values[s].gain + 512) >>> 10;
        int low  = ((-2 * 128 + values[s].offset) * values[s].gain + 512) >>> 10;
        if (high >= level + 2) begin
          candidates.push_back(s);
          modes.push_back(1);
        end else if (-low >= level + 2) begin
          candidates.push_back(s);
          modes.push_back(-1);
        end
      end
      if (candidates.size() == 0) begin
        tb_log::error("no slice reaches CAL_SAT.LEVEL at full scale");
        slice = 0;
        return;
      end
      pick  = tb_rand_range(0, candidates.size() - 1);
      slice = candidates[pick];
      tb_chan_set_saturate(slice, modes[pick]);
      tb_log::info($sformatf("slice %0d held at %s full scale, %s", slice,
                             modes[pick] > 0 ? "positive" : "negative",
                             value_text(values[slice])));
    endtask

    function int port_trim(int slice);
      return int'(signed'(vif.skew_trim[slice]));
    endfunction

    // Steps the lane and checks the trim port of the watched slices in every
    // cycle
    task run_trims(longint cycles, bit [SLICES-1:0] watched, int trims[SLICES], string what);
      int errors = 0;
      repeat (cycles) begin
        env.step();
        for (int s = 0; s < SLICES; s++)
          if (watched[s] && port_trim(s) != trims[s] && errors++ < 4)
            tb_log::error($sformatf("%s: skew_trim[%0d] %0d, expected %0d", what, s, port_trim(s),
                                    trims[s]));
      end
    endtask

    task wait_los(bit value, string what);
      int unsigned status;
      int          count = 0;
      do begin
        env.read(tb_regs::STATUS, status);
        count++;
      end while (((status & ST_LOS) != 0) != value && count < 200);
      if (((status & ST_LOS) != 0) != value) tb_log::error({what, " not seen in STATUS.LOS"});
    endtask

    // -------------------------------------------------------------------------
    // Residuals against the channel's own mismatch
    // -------------------------------------------------------------------------
    // The corrected sample is (x + offset / 2) * gain / 512, so the offset
    // left is (channel offset + offset / 2) * gain / 512. Gain and skew are
    // taken against the mean of all slices.
    task residuals(int profile, cal_row_t row, longint cycles, output bit pass);
      int unsigned updates;
      real         gain_mean = 0.0;
      real         skew_mean = 0.0;
      real         worst_offset = 0.0;
      real         worst_gain = 0.0;
      real         worst_skew = 0.0;

      read_values();
      read_updates(updates);
      for (int s = 0; s < SLICES; s++) begin
        gain_mean += tb_chan_slice_gain(s) * values[s].gain / 512.0;
        skew_mean += tb_chan_slice_skew(s) * 1024.0 + values[s].trim;
      end
      gain_mean /= SLICES;
      skew_mean /= SLICES;

      for (int s = 0; s < SLICES; s++) begin
        real offset = (tb_chan_slice_offset(s) + values[s].offset / 2.0) * values[s].gain / 512.0;
        real gain   = 100.0 * (tb_chan_slice_gain(s) * values[s].gain / 512.0 / gain_mean - 1.0);
        real skew   = tb_chan_slice_skew(s) * 1024.0 + values[s].trim - skew_mean;
        if (real_magnitude(offset) > worst_offset) worst_offset = real_magnitude(offset);
        if (real_magnitude(gain) > worst_gain) worst_gain = real_magnitude(gain);
        if (real_magnitude(skew) > worst_skew) worst_skew = real_magnitude(skew);
      end

      $display("cal residual %-8s offset %5.2f LSB  gain %5.2f %%  skew %5.1f/1024 UI  after %0d cycles, %0d updates",
               tb_chan_name(profile), worst_offset, worst_gain, worst_skew, cycles, updates);
      pass = worst_offset <= row.offset_limit && worst_gain <= row.gain_limit &&
          worst_skew <= row.skew_limit;
      if (!pass)
        tb_log::error($sformatf("%s residual above its limit (%.1f LSB, %.1f %%, %.0f/1024 UI)",
                                tb_chan_name(profile), row.offset_limit, row.gain_limit,
                                row.skew_limit));
    endtask

    // -------------------------------------------------------------------------
    // Bring-up
    // -------------------------------------------------------------------------
    // Host-locked lane with the designed equalizer at the profile's own SNR,
    // random slice mismatch and the calibration on
    task bring_up_host(int profile, int unsigned ctrl_word);
      tb_loops helper = new(env);
      int      coef[TAPS];
      int      scale;

      if (tb_chan_open(profile, seed, LANES) != 0)
        tb_log::error($sformatf("channel profile %0d did not open", profile));
      tb_chan_draw_mismatch(seed);
      env.reset_both();
      env.write(tb_regs::LOS_TIME, tb_regs::field("LOS_TIME.WIN_LOG2", 3) |
                tb_regs::field("LOS_TIME.ASSERT_COUNT", 2) |
                tb_regs::field("LOS_TIME.RELEASE_COUNT", 3));
      helper.design_set(8, coef, scale);
      helper.load_shadow(coef, 8);
      env.write(tb_regs::COEF_CMD, tb_regs::field("COEF_CMD.COMMIT"));
      env.write(tb_regs::SLICER_CFG, tb_regs::field("SLICER_CFG.SCALE", scale) |
                tb_regs::field("SLICER_CFG.MARGIN", 16));
      env.write(tb_regs::DP_CTRL, tb_regs::field("DP_CTRL.THR_DERIVED"));
      env.write(tb_regs::UPDATE, tb_regs::field("UPDATE.APPLY"));
      env.write(tb_regs::CAL_CTRL, ctrl_word);
      env.write(tb_regs::CTRL, tb_regs::field("CTRL.LANE_EN") | tb_regs::field("CTRL.OUT_EN") |
                tb_regs::field("CTRL.PRBS_EN") | tb_regs::field("CTRL.HOST_LOCK"));
      tb_log::info($sformatf("profile %s, host lock, CAL_CTRL 0x%08h", tb_chan_name(profile),
                             ctrl_word));
    endtask

    // Lane on its own loops at the given SNR offset from the BER point, random
    // slice mismatch, calibration on from the lane enable
    task bring_up_loops(tb_loops loops, int profile, int unsigned ctrl_word, real snr_offset,
                        output bit locked, output longint enabled);
      loops.bring_up(profile, 0.0, 0, 1, 0, snr_offset);
      tb_chan_draw_mismatch(seed);
      env.write(tb_regs::CAL_CTRL, ctrl_word);
      enabled = env.apb.access_cycle;
      loops.acquire($sformatf("%s with slice mismatch", tb_chan_name(profile)), locked);
    endtask

    // -------------------------------------------------------------------------
    // cal_conv_p0, cal_conv_p1, cal_conv_p2
    // -------------------------------------------------------------------------
    // Runs inside the BER test, whose bring-up it replaces
    task converge(tb_loops loops, int profile, output bit pass);
      cal_row_t    row = cal_row(profile);
      int unsigned updates;
      longint      start;
      longint      cycles = row.cycles;
      bit          locked;
      bit          tracking = 0;

      void'($value$plusargs("CAL_CYCLES=%d", cycles));
      bring_up_loops(loops, profile, cal_ctrl(1, row.win_log2, STEP_ACQUIRE, row.decided), 0.0,
                     locked, start);
      for (int s = 0; s < 4; s++) begin
        tb_log::info($sformatf("slice %0d: offset %.2f LSB, gain %.4f, skew %.4f UI", s,
                               tb_chan_slice_offset(s), tb_chan_slice_gain(s),
                               tb_chan_slice_skew(s)));
      end

      while (env.cycle - start < cycles) begin
        env.step();
        if (!tracking && tb_bt_cal_updates() >= row.acquire_periods) begin
          env.write(tb_regs::CAL_CTRL, cal_ctrl(1, row.win_log2, row.track_step, row.decided));
          tracking = 1;
          tb_log::info($sformatf("tracking steps from update %0d", tb_bt_cal_updates()));
        end
      end
      residuals(profile, row, env.cycle - start, pass);
      loops.check_still_locked("after convergence");
    endtask

    task t_conv(int profile);
      tb_cal_ber ber = new(env, this);
      ber.run_loops(profile);
      ber.report();
    endtask

    // -------------------------------------------------------------------------
    // cal_sat_slice
    // -------------------------------------------------------------------------
    // Short profile 6 dB above its BER point. One slice stuck at a rail costs
    // about 1/32 of the symbols, so the lane must stay locked with a BER below
    // 5e-2 while it lasts and below 1e-3 after it.
    task t_sat_slice();
      tb_loops          loops = new(env);
      bit               locked;
      int               slice;
      int               lower;
      int               upper;
      int unsigned      saturated;
      int unsigned      updates;
      int unsigned      last_updates;
      cal_value_t       held;
      int               trims[SLICES];
      bit [SLICES-1:0]  watched = '0;
      bit [SLICES-1:0]  moved = '0;
      cal_value_t       first[SLICES];
      longint           enabled;

      bring_up_loops(loops, 0, cal_ctrl(1, LOCK_WIN_LOG2, STEP_ACQUIRE), 6.0, locked, enabled);
      if (!locked) return;
      wait_edges(6);

      // The period in progress may still update the slice, so the values
      // are held from the first edge after the saturation
      read_values();
      stick(slice);
      lower = (slice + SLICES - 1) % SLICES;
      upper  = (slice + 1) % SLICES;
      wait_edges(1);
      read_values();
      read_updates(last_updates);
      held = values[slice];
      first = values;
      foreach (trims[s]) trims[s] = values[s].trim;
      watched[lower] = 1;
      watched[slice]  = 1;
      watched[upper] = 1;

      for (int period = 0; period < 6; period++) begin
        env.wait_apb();
        do begin
          run_trims(1, watched, trims, "saturated slice and neighbours");
        end while (tb_bt_cal_period() != 0);
        run_trims(READ_SETTLE, watched, trims, "saturated slice and neighbours");
        read_saturated(saturated);
        read_updates(updates);
        read_values();
        if (saturated != 32'(1) << slice)
          tb_log::error($sformatf("CAL_SATURATED 0x%08h with only slice %0d at full scale",
                                  saturated, slice));
        if (updates != last_updates + 1)
          tb_log::error($sformatf("CAL_UPDATES %0d after %0d, one update expected", updates,
                                  last_updates));
        last_updates = updates;
        if (!same(values[slice], held))
          tb_log::error($sformatf("saturated slice %0d moved: %s, held %s", slice,
                                  value_text(values[slice]), value_text(held)));
        if (values[lower].trim != trims[lower] || values[upper].trim != trims[upper])
          tb_log::error($sformatf("neighbour trims moved: %0d and %0d, held %0d and %0d",
                                  values[lower].trim, values[upper].trim, trims[lower],
                                  trims[upper]));
        for (int s = 0; s < SLICES; s++) if (!same(values[s], first[s])) moved[s] = 1;
      end

      // Offsets and gains of every other slice, and trims beyond the
      // neighbours, carry on
      for (int s = 0; s < SLICES; s++) begin
        if (s == slice || moved[s]) continue;
        tb_log::error($sformatf("slice %0d did not move in 6 periods beside the saturated one", s));
      end
      loops.check_still_locked("with one slice saturated");
      loops.measure_data(200000, "one slice saturated", 5.0e-2);

      // Release
      tb_chan_set_saturate(slice, 0);
      wait_edges(2);
      read_saturated(saturated);
      if (saturated != 0)
        tb_log::error($sformatf("CAL_SATURATED 0x%08h two periods after the release", saturated));
      wait_edges(4);
      read_values();
      if (same(values[slice], held))
        tb_log::error($sformatf("slice %0d did not resume after the release", slice));
      loops.check_still_locked("after the saturation");
      loops.measure_data(200000, "after the saturation", 1.0e-3);
    endtask

    // -------------------------------------------------------------------------
    // cal_sat_rail
    // -------------------------------------------------------------------------
    // One slice with its gain corrected down by 4 % and 3 LSB of offset toward
    // zero is stuck at each rail in turn. At +127 its corrected code is 119,
    // below the default CAL_SAT.LEVEL of 120, so only its raw code shows it.
    // The slice is released from manual with a step of 1/16 LSB, so its port
    // values stay put until the first edge, and the acquisition step returns
    // for the periods that check the hold.
    task t_sat_rail();
      localparam int GAIN_LOW   = 491;
      localparam int OFFSET_LOW = 6;

      tb_loops          loops = new(env);
      bit               locked;
      longint           enabled;
      int               slice;
      int               lower;
      int               upper;
      int unsigned      saturated;
      cal_value_t       corner;
      cal_value_t       first[SLICES];
      bit [SLICES-1:0]  moved;

      bring_up_loops(loops, 0, cal_ctrl(1, LOCK_WIN_LOG2, STEP_ACQUIRE), 6.0, locked, enabled);
      if (!locked) return;
      wait_edges(6);

      slice = tb_rand_range(0, SLICES - 1);
      lower = (slice + SLICES - 1) % SLICES;
      upper = (slice + 1) % SLICES;

      for (int rail = 1; rail >= -1; rail -= 2) begin

        // Load the corner values through a manual period
        read_values();
        corner        = values[slice];
        corner.gain   = GAIN_LOW;
        corner.offset = -rail * OFFSET_LOW;
        env.write(tb_regs::CAL_SLICE + 4 * slice, slice_word(corner, 1));
        wait_edges(1);
        env.write(tb_regs::CAL_CTRL, cal_ctrl(1, LOCK_WIN_LOG2, 0));
        env.write(tb_regs::CAL_SLICE + 4 * slice, slice_word(corner));
        tb_chan_set_saturate(slice, rail);
        tb_log::info($sformatf("slice %0d held at the %s rail, %s", slice,
                               rail > 0 ? "positive" : "negative", value_text(corner)));

        // Flag from the first full period, values and neighbour trims held
        wait_edges(1);
        env.write(tb_regs::CAL_CTRL, cal_ctrl(1, LOCK_WIN_LOG2, STEP_ACQUIRE));
        read_values();
        if (!same(values[slice], corner))
          tb_log::error($sformatf("slice %0d left its corner values: %s", slice,
                                  value_text(values[slice])));
        first = values;
        moved = '0;
        for (int period = 0; period < 4; period++) begin
          wait_edges(1);
          read_saturated(saturated);
          read_values();
          if (saturated != 32'(1) << slice)
            tb_log::error($sformatf("CAL_SATURATED 0x%08h with slice %0d at the %s rail", saturated,
                                    slice, rail > 0 ? "positive" : "negative"));
          if (!same(values[slice], corner))
            tb_log::error($sformatf("stuck slice %0d moved: %s, held %s", slice,
                                    value_text(values[slice]), value_text(corner)));
          if (values[lower].trim != first[lower].trim || values[upper].trim != first[upper].trim)
            tb_log::error($sformatf("neighbour trims moved: %0d and %0d, held %0d and %0d",
                                    values[lower].trim, values[upper].trim, first[lower].trim,
                                    first[upper].trim));
          for (int s = 0; s < SLICES; s++) if (!same(values[s], first[s])) moved[s] = 1;
        end
        if (moved == '0) tb_log::error("no slice moved beside the stuck one");

        // Release
        tb_chan_set_saturate(slice, 0);
        wait_edges(2);
        read_saturated(saturated);
        if (saturated != 0)
          tb_log::error($sformatf("CAL_SATURATED 0x%08h two periods after the release", saturated));
      end
      loops.check_still_locked("after both rails");
    endtask

    // -------------------------------------------------------------------------
    // cal_los
    // -------------------------------------------------------------------------
    task t_los();
      int unsigned updates;
      int unsigned held_updates;
      int          level;
      int          held_level;
      cal_value_t  held[SLICES];
      int          trims[SLICES];

      bring_up_host(0, cal_ctrl(1, TEST_WIN_LOG2, STEP_ACQUIRE));
      wait_los(0, "LOS release");
      wait_edges(4);
      read_updates(held_updates);
      read_level(held_level);
      if (held_updates < 2)
        tb_log::error($sformatf("only %0d updates before the loss", held_updates));

      // The period that sees the assertion may or may not update, so the
      // values are held from the first edge after it
      tb_chan_set_los(1);
      wait_los(1, "LOS assert");
      wait_edges(1);
      read_updates(held_updates);
      read_values();
      held = values;
      foreach (trims[s]) trims[s] = values[s].trim;
      for (int period = 0; period < 4; period++) begin
        env.wait_apb();
        do run_trims(1, '1, trims, "trims during loss of signal");
        while (tb_bt_cal_period() != 0);
        run_trims(READ_SETTLE, '1, trims, "trims during loss of signal");
        read_updates(updates);
        if (updates != held_updates)
          tb_log::error($sformatf("CAL_UPDATES %0d during loss of signal, %0d before", updates,
                                  held_updates));
      end
      read_values();
      for (int s = 0; s < SLICES; s++)
        if (!same(values[s], held[s]))
          tb_log::error($sformatf("CAL_VALUE[%0d] %s during loss of signal, %s before", s,
                                  value_text(values[s]), value_text(held[s])));
      read_level(level);
      tb_log::info($sformatf("CAL_STATUS.LEVEL %0d during loss of signal, %0d before", level,
                             held_level));
      if (level * 4 > held_level)
        tb_log::error("decision level not taken during loss of signal");

      // Return
      tb_chan_set_los(0);
      wait_los(0, "LOS release after return");
      wait_edges(3);
      read_updates(updates);
      read_level(level);
      tb_log::info($sformatf("%0d updates in 3 periods after the return, level %0d", updates -
                             held_updates, level));
      if (updates < held_updates + 2) tb_log::error("updates did not resume after loss of signal");
      if (level * 4 < held_level * 3) tb_log::error("decision level did not return");
    endtask

    // -------------------------------------------------------------------------
    // cal_override_freeze
    // -------------------------------------------------------------------------
    // Manual slices share one trim sign and sit well below unity gain, so
    // their absence from the common mode shows in the sums of the others.
    // A saturated slice leaves its own gain and its neighbours' trims out.
    task check_sums(bit [SLICES-1:0] manual, string what);
      int unsigned saturated;
      int          gain_count = 0;
      int          trim_count = 0;
      int          gain_sum = 0;
      int          trim_sum = 0;
      read_saturated(saturated);
      for (int s = 0; s < SLICES; s++) begin
        bit lower = saturated[(s + SLICES - 1) % SLICES];
        bit upper = saturated[(s + 1) % SLICES];
        if (manual[s] || saturated[s]) continue;
        gain_count++;
        gain_sum += values[s].gain - 512;
        if (lower || upper) continue;
        trim_count++;
        trim_sum += values[s].trim;
      end
      tb_log::info($sformatf("%s: gain sum %0d over %0d slices, trim sum %0d over %0d, CAL_SATURATED 0x%08h",
                             what, gain_sum, gain_count, trim_sum, trim_count, saturated));
      if (2 * magnitude(gain_sum) > gain_count + 2 || 2 * magnitude(trim_sum) > trim_count + 2)
        tb_log::error($sformatf("%s: common mode of the updating slices off centre", what));
    endtask

    task t_override_freeze();
      int unsigned      ctrl_word = cal_ctrl(1, TEST_WIN_LOG2, STEP_ACQUIRE);
      int unsigned      updates;
      int unsigned      held_updates;
      int unsigned      saturated;
      bit [SLICES-1:0]  manual = '0;
      cal_value_t       forced[SLICES];
      cal_value_t       held[SLICES];
      int               trims[SLICES];
      int               register_trims[SLICES];
      int               sign = tb_rand_chance(50) ? 1 : -1;
      int               released;
      int               stuck;

      // At this window a period has only 256 terms, so COUNT comes down
      bring_up_host(0, ctrl_word);
      env.write(tb_regs::CAL_SAT, tb_regs::field("CAL_SAT.LEVEL", 120) |
                tb_regs::field("CAL_SAT.COUNT", 64));
      wait_edges(8);

      // Manual slices carry their register values on the ports
      while ($countones(manual) < 3) manual[tb_rand_range(0, SLICES - 1)] = 1;
      for (int s = 0; s < SLICES; s++) begin
        if (!manual[s]) continue;
        forced[s].offset = tb_rand_range(-100, 100);
        forced[s].gain   = 512 - tb_rand_range(150, 250);
        forced[s].trim   = sign * tb_rand_range(20, 31);
        env.write(tb_regs::CAL_SLICE + 4 * s, slice_word(forced[s], 1));
        tb_log::info($sformatf("slice %0d manual: %s", s, value_text(forced[s])));
      end
      env.run(CAL_PROCESS + 2);
      foreach (trims[s]) trims[s] = forced[s].trim;
      run_trims(1, manual, trims, "manual trims");
      wait_edges(1);
      for (int period = 0; period < 3; period++) begin
        env.wait_apb();
        do run_trims(1, manual, trims, "manual trims");
        while (tb_bt_cal_period() != 0);
        run_trims(READ_SETTLE, manual, trims, "manual trims");
        read_values();
        for (int s = 0; s < SLICES; s++)
          if (manual[s] && !same(values[s], forced[s]))
            tb_log::error($sformatf("manual slice %0d reads %s, register %s", s,
                                    value_text(values[s]), value_text(forced[s])));
        check_sums(manual, $sformatf("manual, period %0d", period));
      end

      // A slice released from MANUAL starts from its register values
      released = -1;
      for (int s = 0; s < SLICES && released < 0; s++) if (manual[s]) released = s;
      env.write(tb_regs::CAL_SLICE + 4 * released, slice_word(forced[released], 0));
      manual[released] = 0;
      wait_edges(1);
      read_values();
      if (magnitude(values[released].offset - forced[released].offset) > 1)
        tb_log::error($sformatf("released slice %0d offset %0d, register %0d", released,
                                values[released].offset, forced[released].offset));
      wait_edges(1);
      read_values();
      check_sums(manual, "one slice released");

      // FREEZE: no update, while the saturation status carries on
      env.write(tb_regs::CAL_CTRL, ctrl_word | tb_regs::field("CAL_CTRL.FREEZE"));
      wait_edges(2);
      read_updates(held_updates);
      read_values();
      held = values;
      foreach (trims[s]) trims[s] = values[s].trim;
      stick(stuck);
      for (int period = 0; period < 3; period++) begin
        env.wait_apb();
        do run_trims(1, '1, trims, "trims while frozen");
        while (tb_bt_cal_period() != 0);
        run_trims(READ_SETTLE, '1, trims, "trims while frozen");
        read_updates(updates);
        if (updates != held_updates)
          tb_log::error($sformatf("CAL_UPDATES %0d while frozen, %0d before", updates,
                                  held_updates));
      end
      read_saturated(saturated);
      if (saturated != 32'(1) << stuck)
        tb_log::error($sformatf("CAL_SATURATED 0x%08h while frozen, slice %0d at full scale",
                                saturated, stuck));
      read_values();
      for (int s = 0; s < SLICES; s++)
        if (!same(values[s], held[s]))
          tb_log::error($sformatf("CAL_VALUE[%0d] %s while frozen, %s before", s,
                                  value_text(values[s]), value_text(held[s])));
      tb_chan_set_saturate(stuck, 0);
      env.write(tb_regs::CAL_CTRL, ctrl_word);
      wait_edges(3);
      read_updates(updates);
      if (updates < held_updates + 2)
        tb_log::error($sformatf("%0d updates in 3 periods after FREEZE was cleared",
                                updates - held_updates));

      // ENABLE off: the ports follow SKEW_TRIM and CAL_VALUE the start values
      read_values();
      for (int s = 0; s < SLICES; s++) begin
        if (manual[s]) continue;
        env.write(tb_regs::CAL_SLICE + 4 * s, slice_word(values[s], 0));
        forced[s] = values[s];
      end
      for (int s = 0; s < SLICES; s++) begin
        register_trims[s] = tb_rand_range(-32, 31);
        env.write(tb_regs::SKEW_TRIM + 4 * s, register_trims[s] & 'h3f);
      end
      env.write(tb_regs::CAL_CTRL, ctrl_word & ~tb_regs::field("CAL_CTRL.ENABLE"));
      env.run(4);
      run_trims(CAL_PROCESS + 2, '1, register_trims, "skew_trim with ENABLE off");
      read_values();
      for (int s = 0; s < SLICES; s++)
        if (!same(values[s], forced[s]))
          tb_log::error($sformatf("CAL_VALUE[%0d] %s with ENABLE off, CAL_SLICE %s", s,
                                  value_text(values[s]), value_text(forced[s])));
      // An update taken with ENABLE still set may be counted at the next edge
      wait_edges(1);
      read_updates(held_updates);
      run_trims(1, '1, register_trims, "skew_trim with ENABLE off");
      wait_edges(2);
      read_updates(updates);
      if (updates != held_updates)
        tb_log::error($sformatf("CAL_UPDATES %0d with ENABLE off, %0d before", updates,
                                held_updates));

      // ENABLE on again: the ports start from CAL_SLICE and hold until the
      // first update
      env.write(tb_regs::CAL_CTRL, ctrl_word);
      env.run(4);
      foreach (trims[s]) trims[s] = forced[s].trim;
      while (tb_bt_cal_updates() == held_updates)
        run_trims(1, '1, trims, "skew_trim after ENABLE on");
      wait_edges(3);
      read_updates(updates);
      if (updates < held_updates + 2) tb_log::error("updates did not resume after ENABLE on");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // BER with the calibration converged
  // ---------------------------------------------------------------------------
  // The double-precision receiver takes the channel's ideal-ADC reference at
  // the same SNR, noise and jitter, so the ratio shows what the slice
  // mismatch left after calibration costs the lane.
  class tb_cal_ber extends tb_loops_ber;
    tb_cal cal;
    bit    converged;

    function new(tb_env env, tb_cal cal);
      super.new(env);
      this.cal    = cal;
      ratio_limit = BER_RATIO;
    endfunction

    virtual task bring_up(int unsigned seed);
      cal.converge(loops, profile, converged);
      if (tb_float_ideal_adc(1) != 0) tb_log::error("channel has no ideal-ADC reference");
      scale = loops.scale;
      env.sb.restart_data();
      env.sb.data_centred = 1;
      env.run(LANE_LATENCY + 4);
      env.sb.check_data = 1;
      for (int i = 0; i < 4 * LANE_LATENCY && !env.sb.data_aligned; i++) env.step();
      if (!env.sb.data_aligned) tb_log::error("decoded data never aligned with the transmitter");
      delta = env.sb.data_delta;
    endtask

    function void report();
      longint lane_total = 0;
      longint model_total = 0;
      longint counted = 0;
      real    ratio;
      for (longint v = measure_start; v < measure_end; v++) begin
        if (!lane_errors.exists(v) || !model_errors.exists(v)) continue;
        counted += LANES;
        lane_total += lane_errors[v];
        model_total += model_errors[v];
      end
      ratio = model_total ? real'(lane_total) / real'(model_total) : 0.0;
      $display("cal ber ratio %-8s lane %.3e  ideal-ADC model %.3e  ratio %.3f  limit %.1f  over %0d symbols",
               tb_chan_name(profile), counted ? real'(lane_total) / real'(2 * counted) : 0.0,
               counted ? real'(model_total) / real'(2 * counted) : 0.0, ratio, BER_RATIO, counted);
    endfunction
  endclass

endpackage
