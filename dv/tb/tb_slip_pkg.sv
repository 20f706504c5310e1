// =============================================================================
// tb_slip_pkg.sv : false lock and slip lane tests
// =============================================================================

`timescale 1ns / 10ps

package tb_slip_pkg;

  import dm_pkg::*;
  import tb_lane_pkg::*;
  import tb_loops_pkg::*;

  // Offset steps and jumps wait this long for the loss of lock
  localparam int LOL_WAIT = 10000;

  class tb_slip extends tb_loops;

    function new(tb_env env);
      super.new(env);
    endfunction

    // -------------------------------------------------------------------------
    // Entry
    // -------------------------------------------------------------------------
    task run_slip(string test);
      int  p = 0;
      real offset = 0.0;
      real phase = -1.0;
      this.test = test;
      void'($value$plusargs("PROFILE=%d", p));
      void'($value$plusargs("PPM=%f", offset));
      void'($value$plusargs("PHASE=%f", phase));
      case (test)
        "false_lock": t_false_lock(p, offset);
        "acq_at":     t_acq_at(p, offset, phase);
        "slip_freq":  t_slip_freq();
        "slip_jump":  t_slip_jump();
        default:      tb_log::error($sformatf("unknown slip test '%s'", test));
      endcase
      env.watch_pi = 0;
    endtask

    // -------------------------------------------------------------------------
    // Helpers
    // -------------------------------------------------------------------------
    // F that follows the channel offset, in units of 2**-12 code per cycle
    function int expected_freq(real offset);
      return int'(-offset * 1.0e-6 * LANES * 128.0 * 4096.0);
    endfunction

    // A slipping loop sits a bin or more away from the channel's frequency
    task check_freq(real offset, string what);
      int unsigned word;
      int          freq;
      int          tolerance = (FREQ_STEP_224 * LANES / LANE_WIDTH_DEFAULT) / 4;
      env.read(ADDR_CDR_FREQ, word);
      freq = $signed(word[15:0]);
      tb_log::figure($sformatf("%s: CDR_FREQ %0d, the offset of %.1f ppm needs %0d", what, freq,
                               offset, expected_freq(offset)));
      if (freq > expected_freq(offset) + tolerance || freq < expected_freq(offset) - tolerance)
        tb_log::error($sformatf("%s: CDR_FREQ %0d more than %0d from %0d, the loop slips", what,
                                freq, tolerance, expected_freq(offset)));
    endtask

    // Waits for a relock by loss of lock and then for the lock after it
    task expect_lol(longint from, string what, output bit locked);
      int unsigned relocks;
      int          state;
      int          cause;
      int          bin_index;
      longint      lost;
      locked = 0;
      do begin
        read_relocks(relocks);
      end while (relocks == relocks_at_lock && env.cycle - from < LOL_WAIT);
      read_status(state, cause, bin_index);
      if (relocks == relocks_at_lock) begin
        tb_log::error($sformatf("%s: no relock within %0d cycles", what, LOL_WAIT));
        return;
      end
      if (cause != CAUSE_LOL)
        tb_log::error($sformatf("%s: relock cause %0d, expected loss of lock", what, cause));
      lost = env.cycle;
      tb_log::figure($sformatf("%s: loss of lock seen %0d cycles after the event", what,
                               lost - from));
      wait_lock(LOCK_LIMIT, lost, {what, ", relock"}, locked);
      if (locked)
        tb_log::figure($sformatf("%s: locked again %0d cycles after the loss of lock", what,
                                 lock_cycle - lost));
    endtask

    // -------------------------------------------------------------------------
    // false_lock
    // -------------------------------------------------------------------------
    // Acquisition from the cold-start settings. A lane that locks while it
    // slips shows a frequency away from the channel's and a BER near 1e-1.
    task t_false_lock(int profile, real offset);
      bit locked;
      bring_up(profile, offset);
      acquire($sformatf("false_lock %s %.0f ppm", tb_chan_name(profile), offset), locked);
      if (!locked) return;
      env.run(2048);
      check_freq(offset, "after lock");
      measure_data(1000000, "after lock", 1.0e-3);
      check_freq(offset, "after the BER window");
      check_still_locked("after the BER window");
    endtask

    // -------------------------------------------------------------------------
    // acq_at
    // -------------------------------------------------------------------------
    // Acquisition at a given start phase and channel seed, under adaptation
    // ownership from the cold-start settings, as the model sweep runs it
    task t_acq_at(int profile, real offset, real phase);
      bit          locked;
      int unsigned lock_time;
      bring_up(profile, offset, 1);
      if (phase >= 0.0) begin
        start_phase = phase;
        tb_loops_set_phase(phase);
      end
      tb_log::info($sformatf("start phase %.3f UI, channel seed %0d", start_phase, seed));
      acquire($sformatf("acq_at %s %.1f ppm", tb_chan_name(profile), offset), locked);
      if (!locked) return;
      env.read(ADDR_SEQ_LOCK_TIME, lock_time);
      tb_log::info($sformatf("SEQ_LOCK_TIME %0d", lock_time));
      check_freq(offset, "after lock");
      measure_data(1000000, "after lock", 1.0e-3);
      check_still_locked("after the BER window");
    endtask

    // -------------------------------------------------------------------------
    // slip_freq
    // -------------------------------------------------------------------------
    // A step of the clock offset from 0 to +150 ppm after lock is beyond the
    // pull-in of the tracking gains, so the loop slips until the lock test
    // drops the lock. The search then finds the new offset.
    task t_slip_freq();
      bit     locked;
      longint event_cycle;
      bring_up(0, 0.0);
      acquire("slip_freq first acquisition", locked);
      if (!locked) return;
      measure_data(200000, "before the step", 1.0e-3);

      tb_loops_set_ppm(150.0);
      event_cycle = env.cycle;
      tb_log::info("clock offset stepped to +150 ppm");
      expect_lol(event_cycle, "offset step", locked);
      if (!locked) return;
      env.run(2048);
      check_freq(150.0, "after the relock");
      measure_data(1000000, "after the relock", 1.0e-3);
      check_still_locked("after the relock");
    endtask

    // -------------------------------------------------------------------------
    // slip_jump
    // -------------------------------------------------------------------------
    // A jump of one UI drops one symbol but leaves the eye and the detector
    // as they were, so the lane stays locked and the data realign. A jump of
    // half a UI puts the sampling instant on the eye edge, where the lock is
    // lost and acquired again.
    task t_slip_jump();
      bit          locked;
      int unsigned relocks;
      int unsigned status;
      longint      event_cycle;
      bring_up(0, 50.0);
      acquire("slip_jump first acquisition", locked);
      if (!locked) return;
      measure_data(200000, "before the jumps", 1.0e-3);

      // One UI
      tb_loops_set_phase(start_phase + 1.0);
      tb_log::info("channel phase jumped by one UI");
      env.run(LOL_WAIT);
      read_relocks(relocks);
      env.read(tb_regs::STATUS, status);
      if (relocks != relocks_at_lock || !(status & ST_LOCKED))
        tb_log::error("one-UI jump: the lock was dropped with the eye open");
      check_freq(50.0, "after the one-UI jump");
      measure_data(1000000, "after the one-UI jump", 1.0e-3);
      check_still_locked("after the one-UI jump");

      // Half a UI
      tb_loops_set_phase(start_phase + 1.5);
      event_cycle = env.cycle;
      tb_log::info("channel phase jumped by half a UI");
      expect_lol(event_cycle, "half-UI jump", locked);
      if (!locked) return;
      env.run(2048);
      check_freq(50.0, "after the relock");
      measure_data(1000000, "after the relock", 1.0e-3);
      check_still_locked("after the relock");
    endtask
  endclass

endpackage
