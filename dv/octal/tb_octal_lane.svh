// =============================================================================
// tb_octal_lane.svh : settings, log and script of one lane
// =============================================================================

  // ---------------------------------------------------------------------------
  // Run settings and log
  // ---------------------------------------------------------------------------
  typedef enum {
    HIT_RESET,
    HIT_LOS,
    HIT_RELOCK
  } hit_e;

  class octal_log;
    static int errors;
    static int max_errors = 40;

    static function void error(int lane, longint cycle, string message);
      errors++;
      if (errors <= max_errors) $display("ERROR   lane %0d cycle %0d: %s", lane, cycle, message);
      $fflush();
    endfunction

    static function void info(int lane, longint cycle, string message);
      $display("INFO    lane %0d cycle %0d: %s", lane, cycle, message);
      $fflush();
    endfunction

    static function void figure(int lane, string message);
      $display("FIGURE  lane %0d: %s", lane, message);
      $fflush();
    endfunction
  endclass

  class octal_plan;
    static int unsigned seed          = 1;
    static bit          disturb       = 1;
    static bit          calibrate     = 1;
    static bit          compare_only  = 0;
    static real         snr_margin    = 0.0;
    static longint      lock_limit    = 60000;
    static longint      cal_cycles    = 32768;
    static longint      ber_cycles    = 4096;
    static longint      phase_two     = 60000;
    static longint      span          = 40000;
    static longint      hit_gap       = 2500;
    static longint      observe_gap   = 8192;
    static longint      window        = 1024;
    static int          cal_win_log2  = 9;
    static int          cal_long_log2 = 12;
    static int          cal_step      = 4;
    static real         cal_ratio     = 0.7;

    // Residual limits of the datasheet's convergence table, offset in LSB,
    // gain in percent and skew in 1/1024 UI, for the short, long and
    // jittery profiles
    static real         cal_limit[3][3] = '{'{1.0, 1.0, 4.0}, '{1.0, 1.0, 10.0}, '{1.0, 1.0, 4.0}};
    static real         ber_limit     = 1.0e-3;

    // PRBS_CFG.BURST scaled from its default of 64 errors in 448 bits to the
    // 64 bits of a vector at width 32
    static int          prbs_burst    = 9;

    // Channel of every lane
    static int          profile[LANE_COUNT] = '{0, 1, 2, 0, 1, 2, 0, 2};
    static real         ppm[LANE_COUNT]     = '{-150.0, 63.0, 100.0, 21.0, -100.0, -63.0, 150.0, -21.0};

    // Disturbances, one lane at a time
    static int          hit_lane[$]  = '{2, 5, 7, 0, 4, 3};
    static hit_e        hit_kind[$]  = '{HIT_RESET, HIT_LOS, HIT_RELOCK, HIT_LOS, HIT_RELOCK, HIT_RESET};
    static int          hits         = 6;

    static function void load();
      int flag;
      void'($value$plusargs("SEED=%d", seed));
      if ($value$plusargs("DISTURB=%d", flag)) disturb = flag != 0;
      if ($value$plusargs("CAL=%d", flag)) calibrate = flag != 0;
      void'($value$plusargs("SNR_MARGIN=%f", snr_margin));
      void'($value$plusargs("LOCK_LIMIT=%d", lock_limit));
      void'($value$plusargs("CAL_CYCLES=%d", cal_cycles));
      void'($value$plusargs("BER_CYCLES=%d", ber_cycles));
      void'($value$plusargs("PHASE_TWO=%d", phase_two));
      void'($value$plusargs("SPAN=%d", span));
      void'($value$plusargs("HITS=%d", hits));
      void'($value$plusargs("HIT_GAP=%d", hit_gap));
      void'($value$plusargs("CAL_WIN=%d", cal_win_log2));
      void'($value$plusargs("CAL_LONG_WIN=%d", cal_long_log2));
      void'($value$plusargs("CAL_STEP=%d", cal_step));
      void'($value$plusargs("CAL_RATIO=%f", cal_ratio));
      if ($value$plusargs("COMPARE=%d", flag)) compare_only = flag != 0;
      if (hits > hit_lane.size()) hits = hit_lane.size();
      for (int h = 0; h < hits; h++)
        for (int k = 0; k < h; k++)
          if (hit_lane[k] == hit_lane[h])
            octal_log::error(hit_lane[h], 0, "the plan disturbs this lane more than once");
    endfunction

    // The disturbances start hit_gap cycles apart, each on its own lane, so
    // the recoveries overlap. The lanes left alone are compared with the
    // undisturbed run throughout, the others up to their own disturbance.
    static function longint hit_cycle(int hit);
      return phase_two + hit * hit_gap;
    endfunction

    static function longint end_cycle();
      return phase_two + (hits > 0 ? hits - 1 : 0) * hit_gap + span;
    endfunction

    // First cycle at which the lane may differ from the undisturbed run
    static function longint first_touch(int lane);
      if (!disturb) return end_cycle() + window;
      for (int hit = 0; hit < hits; hit++) if (hit_lane[hit] == lane) return hit_cycle(hit);
      return end_cycle() + window;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One lane: ports, APB master and script
  // ---------------------------------------------------------------------------
  class octal_lane;
    typedef enum {
      APB_IDLE,
      APB_SETUP,
      APB_ACCESS
    } phase_e;

    octal_vif_t          vif;
    int                  index;
    longint              cycle;
    bit                  rst_n;
    bit                  presetn;
    bit [ADC_W-1:0]      vector;

    // APB transfer in flight
    phase_e              phase;
    bit                  write;
    bit [APB_ADDR_W-1:0] addr;
    bit [APB_DATA_W-1:0] wdata;
    bit [APB_STRB_W-1:0] strb;
    bit                  done;
    bit [APB_DATA_W-1:0] rdata;
    bit                  err;
    longint              access_cycle;

    // Channel and host settings
    int                  profile;
    int unsigned         seed;
    real                 snr_db;
    real                 ppm;
    real                 start_phase;
    int                  scale;
    int                  shadow[TAPS];
    int                  target_scale;
    int                  alpha;
    int                  los_low;
    int                  los_high;

    // Status kept between checks
    longint              lock_cycle;
    longint              clear_cycle;
    bit                  irq_watch;
    bit                  irq_seen;
    int unsigned         relocks;
    real                 residual_start[3];

    // Register addresses
    int CTRL, DP_CTRL, UPDATE, STATUS, IRQ_STATUS, LOS_THRESH, SLICER_CFG;
    int IRQ_ENABLE, LOS_TIME, PRBS_CFG, PRBS_CTRL, PRBS_ERRORS, PRBS_BEATS, OUT_DROPS, SHADOW_CURSOR;
    int SHADOW_COEF, CDR_GAIN, ADAPT_INIT, SEQ_CTRL, SEQ_FREQ, SEQ_STATUS;
    int SEQ_RELOCKS, SEQ_CMD, SEQ_LOCK_TIME, CAL_CTRL, CAL_STATUS, CAL_SATURATED, CAL_UPDATES;
    int CAL_VALUE;

    function new(octal_vif_t vif, int index);
      this.vif   = vif;
      this.index = index;
      phase      = APB_IDLE;
      rst_n      = 0;
      presetn    = 0;
      vif.rst_n      = 1'b0;
      vif.presetn    = 1'b0;
      vif.psel       = 1'b0;
      vif.penable    = 1'b0;
      vif.pwrite     = 1'b0;
      vif.paddr      = '0;
      vif.pwdata     = '0;
      vif.pstrb      = '0;
      vif.pprot      = '0;
      vif.tready     = 1'b0;
      vif.adc_sample = '0;
      load_addresses();
    endfunction

    function int need(string name);
      int address = tb_octal_addr(name);
      if (address < 0) error($sformatf("register %s missing from the header table", name));
      return address;
    endfunction

    function void load_addresses();
      CTRL           = need("CTRL");
      DP_CTRL        = need("DP_CTRL");
      UPDATE         = need("UPDATE");
      STATUS         = need("STATUS");
      IRQ_STATUS     = need("IRQ_STATUS");
      LOS_THRESH     = need("LOS_THRESH");
      SLICER_CFG     = need("SLICER_CFG");
      IRQ_ENABLE     = need("IRQ_ENABLE");
      LOS_TIME       = need("LOS_TIME");
      PRBS_CFG       = need("PRBS_CFG");
      PRBS_CTRL      = need("PRBS_CTRL");
      PRBS_ERRORS    = need("PRBS_ERRORS");
      PRBS_BEATS     = need("PRBS_BEATS");
      OUT_DROPS      = need("OUT_DROPS");
      SHADOW_CURSOR  = need("SHADOW_CURSOR");
      SHADOW_COEF    = need("SHADOW_COEF");
      CDR_GAIN       = need("CDR_GAIN");
      ADAPT_INIT     = need("ADAPT_INIT");
      SEQ_CTRL       = need("SEQ_CTRL");
      SEQ_FREQ       = need("SEQ_FREQ");
      SEQ_STATUS     = need("SEQ_STATUS");
      SEQ_RELOCKS    = need("SEQ_RELOCKS");
      SEQ_CMD        = need("SEQ_CMD");
      SEQ_LOCK_TIME  = need("SEQ_LOCK_TIME");
      CAL_CTRL       = need("CAL_CTRL");
      CAL_STATUS     = need("CAL_STATUS");
      CAL_SATURATED  = need("CAL_SATURATED");
      CAL_UPDATES    = need("CAL_UPDATES");
      CAL_VALUE      = need("CAL_VALUE");
    endfunction

    function void error(string message);
      octal_log::error(index, cycle, message);
    endfunction

    function void info(string message);
      octal_log::info(index, cycle, message);
    endfunction

    // -------------------------------------------------------------------------
    // One cycle
    // -------------------------------------------------------------------------
    // Inputs change at the falling edge and outputs are read a quarter cycle
    // later, which the rising edge still sees unchanged.
    task step();
      @(negedge vif.clk);
      vif.rst_n   <= rst_n;
      vif.presetn <= presetn;
      drive_apb();
      tb_octal_step(index, cycle, int'(vif.pi_code), vif.skew_trim, vector);
      vif.adc_sample <= vector;
      vif.tready     <= 1'b1;
      #0.5;

      if (phase == APB_ACCESS && vif.pready) begin
        done         = 1;
        rdata        = vif.prdata;
        err          = vif.pslverr;
        access_cycle = cycle;
      end
      tb_octal_ports(index, cycle, int'(vif.tvalid), vif.tdata, vif.tuser, int'(vif.pi_code),
                       vif.skew_trim, int'(vif.irq), {vif.pslverr, vif.pready}, vif.prdata);
      if (irq_watch && vif.irq && !irq_seen) begin
        irq_seen = 1;
        error("irq asserted while the lane is left alone");
      end
      if (phase == APB_SETUP) phase = APB_ACCESS;
      else if (phase == APB_ACCESS && done) phase = APB_IDLE;
      cycle++;
    endtask

    task run(longint cycles);
      repeat (cycles) step();
    endtask

    task run_until(longint target);
      wait_apb();
      while (cycle < target) step();
    endtask

    // Idle cycles carry random address and data, so nothing may rely on them
    function void drive_apb();
      vif.pprot <= 3'(tb_octal_rand(index));
      if (phase == APB_IDLE) begin
        vif.psel    <= 1'b0;
        vif.penable <= 1'b0;
        vif.pwrite  <= 1'(tb_octal_rand(index));
        vif.paddr   <= APB_ADDR_W'(tb_octal_rand(index));
        vif.pwdata  <= tb_octal_rand(index);
        vif.pstrb   <= 4'(tb_octal_rand(index));
      end else begin
        vif.psel    <= 1'b1;
        vif.penable <= phase == APB_ACCESS;
        vif.pwrite  <= write;
        vif.paddr   <= addr;
        vif.pwdata  <= wdata;
        vif.pstrb   <= strb;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Register access
    // -------------------------------------------------------------------------
    task wait_apb();
      while (phase != APB_IDLE) step();
    endtask

    task access(bit is_write, int address, int unsigned data);
      wait_apb();
      write = is_write;
      addr  = APB_ADDR_W'(address);
      wdata = is_write ? data : tb_octal_rand(index);
      strb  = is_write ? 4'hf : 4'(tb_octal_rand(index));
      done  = 0;
      phase = APB_SETUP;
      wait_apb();
    endtask

    task write_reg(int address, int unsigned data);
      access(1, address, data);
      if (err) error($sformatf("write 0x%08h to 0x%03h refused", data, address));
    endtask

    task read_reg(int address, output int unsigned data);
      access(0, address, 0);
      data = rdata;
      if (err) error($sformatf("read of 0x%03h refused", address));
    endtask

    task read_state(output int state, output int cause);
      int unsigned word;
      read_reg(SEQ_STATUS, word);
      state = take(word, 0, 3);
      cause = take(word, 4, 3);
    endtask

    // -------------------------------------------------------------------------
    // Channel and bring-up
    // -------------------------------------------------------------------------
    function void open_channel();
      profile     = octal_plan::profile[index];
      ppm         = octal_plan::ppm[index];
      seed        = 1000 * (index + 1) + octal_plan::seed;
      snr_db      = tb_octal_snr_point(profile) + octal_plan::snr_margin;
      if (tb_octal_snr_point(profile) < 0.0)
        error($sformatf("no SNR point for profile %0d", profile));
      if (tb_octal_open(index, profile, seed, WIDTH, snr_db) != 0)
        error($sformatf("channel profile %0d did not open", profile));
      start_phase = real'(tb_octal_rand(index) % 1000) / 1000.0;
      tb_octal_timing(index, ppm, start_phase);
      tb_octal_mismatch(index, 2.0, 0.03, 0.015);
    endfunction

    function real mean_sample();
      longint sum = 0;
      for (int p = 0; p < SLICES; p++) begin
        int value = $signed(vector[SAMPLE_W*p+:SAMPLE_W]);
        sum += value < 0 ? -value : value;
      end
      return real'(sum) / SLICES;
    endfunction

    task automatic mean_level(int cycles, output real level);
      real sum = 0.0;
      repeat (cycles) begin
        step();
        sum += mean_sample();
      end
      level = sum / cycles;
    endtask

    // The mean |sample| is measured with the lane in reset, with the signal
    // and without it, and the cold-start LOS levels must lie between.
    task reset_lane();
      real signal;
      real noise;
      rst_n   = 0;
      presetn = 0;
      run(4);
      mean_level(64, signal);
      tb_octal_los(index, 1);
      run(8);
      mean_level(64, noise);
      tb_octal_los(index, 0);
      run(8);
      los_low  = COLD_LOS_LOW;
      los_high = COLD_LOS_HIGH;
      if (los_high >= signal || los_low <= noise + 2.0)
        error($sformatf("cold-start LOS levels not between %.1f and %.1f", noise, signal));
      rst_n   = 1;
      presetn = 1;
    endtask

    // Slicer scale from the cold-start settings, with the preset list at its
    // reset values. The host's shadow holds the 1 + alpha D design at the
    // alpha of the SNR point, and the sequencer commits it at MLSE enable
    // with a level table from ADAPT_INIT. A shadow equal to the preset
    // leaves the long profile near 4e-3 after lock at its point.
    // The search grid stays at 30 ppm per bin and every gain shift is
    // lowered by log2 of 224/32 for the reduced width.
    task program_host();
      int  shift = int'($ln(real'(LANE_WIDTH_DEFAULT) / WIDTH) / $ln(2.0) + 0.5);
      real point_alpha;

      scale = COLD_SCALE;

      // 1 + alpha D shadow
      point_alpha = tb_octal_point_alpha(profile);
      if (point_alpha < 0.0) error($sformatf("no alpha for profile %0d", profile));
      if (tb_octal_design_target(index, CURSOR, point_alpha) != 0)
        error("channel 1 + alpha D design failed");
      for (int k = 0; k < TAPS; k++) shadow[k] = tb_octal_target_coef(index, k);
      target_scale = tb_octal_target_scale(index);
      alpha        = int'($floor(256.0 * point_alpha + 0.5));
      if (alpha > 255) alpha = 255;

      for (int k = 0; k < TAPS; k++) write_reg(SHADOW_COEF + 4 * k, shadow[k] & 'h3ff);
      write_reg(SHADOW_CURSOR, CURSOR);

      write_reg(ADAPT_INIT, put(0, 9, target_scale) | put(16, 8, alpha));
      write_reg(SLICER_CFG, put(0, 9, scale) | put(16, 9, 3 * scale / 8));
      write_reg(DP_CTRL, THR_DERIVED);
      write_reg(UPDATE, APPLY);
      write_reg(LOS_THRESH, put(0, 8, los_low) | put(8, 8, los_high));
      write_reg(PRBS_CFG, put(0, 9, octal_plan::prbs_burst));

      // Two low windows assert LOS, so a cut signal is seen as a loss of
      // signal before the lock test counts its own bad windows
      write_reg(LOS_TIME, put(0, 4, 8) | put(8, 8, 2) | put(16, 8, 4));

      write_reg(SEQ_FREQ, put(0, 16, (FREQ_STEP_224 * WIDTH + LANE_WIDTH_DEFAULT / 2) /
                                     LANE_WIDTH_DEFAULT) | put(16, 4, FREQ_BINS));
      write_reg(CDR_GAIN, put(0, 5, 2 - shift < 0 ? 0 : 2 - shift) | put(8, 5, 9 - shift) |
                put(16, 5, 5 - shift) | put(24, 5, 13 - shift));
      write_reg(SEQ_CTRL, put(0, 1, 1) | put(1, 1, 1));
    endtask

    task wait_lock(longint from, string what, output bit locked);
      int unsigned status;
      int          state;
      int          cause;
      locked = 0;
      do begin
        read_reg(STATUS, status);
        locked = (status & ST_LOCKED) != 0;
      end while (!locked && cycle - from < octal_plan::lock_limit);
      read_state(state, cause);
      if (!locked) begin
        error($sformatf("%s: no lock within %0d cycles, sequencer in %s", what,
                        octal_plan::lock_limit, state_name(state)));
        return;
      end
      lock_cycle = access_cycle;
      if (state != SEQ_LOCKED)
        error($sformatf("%s: STATUS.LOCKED with the sequencer in %s", what, state_name(state)));
      octal_log::figure(index, $sformatf("%s: lock after %0d cycles", what, lock_cycle - from));
    endtask

    task wait_state(int target, longint limit, string what, output bit seen);
      int     state;
      int     cause;
      longint start = cycle;
      seen = 0;
      do begin
        read_state(state, cause);
        seen = state == target;
      end while (!seen && cycle - start < limit);
      if (!seen)
        error($sformatf("%s: sequencer not in %s after %0d cycles (%s)", what, state_name(target),
                        limit, state_name(state)));
    endtask

    // Decoded bits against the channel's own source bits. The PRBS counters
    // restart here, so check_prbs counts from this point on.
    task measure_data(string what);
      longint bits;
      longint errors;
      real    ber;
      write_reg(PRBS_CTRL, 1);
      clear_cycle = access_cycle;
      tb_octal_check(index, 1);
      run(octal_plan::ber_cycles);
      tb_octal_check(index, 0);
      bits   = tb_octal_bits(index);
      errors = tb_octal_errors(index);
      ber    = bits > 0 ? real'(errors) / real'(bits) : 1.0;
      octal_log::figure(index, $sformatf("%s: %0d bits checked, %0d errors, BER %.2e (%0d beats skipped)",
                                         what, bits, errors, ber, tb_octal_skipped(index)));
      if (bits < octal_plan::ber_cycles * TDATA_W * 9 / 10)
        error($sformatf("%s: only %0d bits checked against the transmitter", what, bits));
      if (ber >= octal_plan::ber_limit)
        error($sformatf("%s: BER %.2e not below %.0e", what, ber, octal_plan::ber_limit));
    endtask

    task check_prbs(string what);
      int unsigned status;
      int unsigned errors;
      int unsigned beats;
      real         ber;
      read_reg(STATUS, status);
      read_reg(PRBS_ERRORS, errors);
      read_reg(PRBS_BEATS, beats);
      ber = beats ? real'(errors) / (real'(beats) * TDATA_W) : 1.0;
      octal_log::figure(index, $sformatf("%s: PRBS_ERRORS %0d over %0d beats, BER %.2e", what,
                                         errors, beats, ber));
      if (!(status & ST_PRBS_LOCK)) error({what, ": STATUS.PRBS_LOCK low"});

      // Every vector after the clear is checked, less the checker's latency
      if (longint'(beats) < access_cycle - clear_cycle - 80)
        error($sformatf("%s: %0d beats checked in %0d cycles", what, beats,
                        access_cycle - clear_cycle));
      if (ber >= octal_plan::ber_limit) error($sformatf("%s: PRBS BER %.2e", what, ber));
    endtask

    // -------------------------------------------------------------------------
    // Calibration
    // -------------------------------------------------------------------------
    task read_cal_values();
      int unsigned word;
      for (int s = 0; s < SLICES; s++) begin
        read_reg(CAL_VALUE + 4 * s, word);
        tb_octal_cal_value(index, s, word);
      end
    endtask

    // The long profile decides too often wrongly at the ADC, so it runs on
    // the plain sample with a longer window.
    task start_cal();
      int          win_log2 = profile == 1 ? octal_plan::cal_long_log2 : octal_plan::cal_win_log2;
      int unsigned ctrl;
      read_cal_values();
      for (int kind = 0; kind < 3; kind++) residual_start[kind] = tb_octal_cal_residual(index, kind);
      ctrl = CAL_ENABLE | CAL_ALL_EN | (profile == 1 ? 0 : CAL_DECIDED) | put(8, 4, win_log2) |
          put(16, 3, octal_plan::cal_step) | put(20, 3, octal_plan::cal_step) |
          put(24, 3, octal_plan::cal_step);
      write_reg(CAL_CTRL, ctrl);
    endtask

    task check_cal();
      string       names[3] = '{"offset (LSB)", "gain (%)", "skew (1/1024 UI)"};
      int unsigned updates;
      int unsigned level;
      int unsigned saturated;
      real         residual;
      read_reg(CAL_UPDATES, updates);
      read_reg(CAL_STATUS, level);
      read_reg(CAL_SATURATED, saturated);
      read_cal_values();
      octal_log::figure(index, $sformatf("calibration: %0d updates, level %0d, saturated 0x%08h",
                                         updates, take(level, 0, 7), saturated));
      if (updates == 0) error("CAL_UPDATES still 0");
      if (saturated != 0) error($sformatf("slices 0x%08h saturated on a healthy channel", saturated));
      for (int kind = 0; kind < 3; kind++) begin
        residual = tb_octal_cal_residual(index, kind);
        octal_log::figure(index, $sformatf("calibration residual %s: RMS %.3f from %.3f", names[kind],
                                           residual, residual_start[kind]));
        // The run is far shorter than the convergence table's, so a residual
        // passes when it has fallen to cal_ratio of its start, or when it is
        // within the table's limit and no larger than at the start.
        if (residual > octal_plan::cal_ratio * residual_start[kind] &&
            (residual > octal_plan::cal_limit[profile][kind] || residual > residual_start[kind]))
          error($sformatf("%s correction did not move toward the mismatch (RMS %.3f from %.3f)",
                          names[kind], residual, residual_start[kind]));
      end
    endtask

    // -------------------------------------------------------------------------
    // Checks while other lanes are disturbed
    // -------------------------------------------------------------------------
    // irq follows a cleared IRQ_STATUS one cycle later
    task watch_irq();
      run(2);
      irq_watch = 1;
      irq_seen  = 0;
    endtask

    task observe(string what);
      int unsigned status;
      int unsigned count;
      int unsigned errors;
      int unsigned beats;
      int unsigned irq_status;
      int unsigned drops;
      read_reg(STATUS, status);
      read_reg(SEQ_RELOCKS, count);
      read_reg(PRBS_ERRORS, errors);
      read_reg(PRBS_BEATS, beats);
      read_reg(IRQ_STATUS, irq_status);
      read_reg(OUT_DROPS, drops);
      tb_octal_note(index, cycle, what, status, count, errors, beats);
      tb_octal_note(index, cycle, {what, "_irq"}, irq_status, drops, 0, 0);
      if (!(status & ST_LOCKED)) error({what, ": not locked"});
      if (status & ST_LOS) error({what, ": STATUS.LOS set"});
      if (!(status & ST_PRBS_LOCK)) error({what, ": PRBS checker not locked"});
      if (count != relocks) error($sformatf("%s: %0d relocks, %0d expected", what, count, relocks));
      if (irq_status & IRQ_UPSET) error($sformatf("%s: IRQ_STATUS 0x%02h", what, irq_status));
      if (drops != 0) error($sformatf("%s: %0d vectors dropped", what, drops));
    endtask

    // -------------------------------------------------------------------------
    // Disturbances
    // -------------------------------------------------------------------------
    task hit(hit_e kind, longint deadline);
      int unsigned count;
      int unsigned status;
      int          state;
      int          cause;
      bit          seen;
      bit          locked;
      longint      start = cycle;

      irq_watch = 0;
      case (kind)
        HIT_RESET: begin
          info("rst_n low for 8 cycles");
          rst_n = 0;
          run(8);
          rst_n = 1;
          read_reg(SEQ_RELOCKS, count);
          read_state(state, cause);
          if (count != 0) error($sformatf("SEQ_RELOCKS %0d after rst_n", count));
          if (cause != CAUSE_NONE) error($sformatf("relock cause %0d kept through rst_n", cause));
          relocks = 0;
        end
        HIT_LOS: begin
          info("signal cut");
          tb_octal_los(index, 1);
          wait_state(SEQ_WAIT_SIGNAL, 8000, "loss of signal", seen);
          read_reg(STATUS, status);
          read_state(state, cause);
          read_reg(SEQ_RELOCKS, count);
          if (!(status & ST_LOS)) error("STATUS.LOS low during the loss of signal");
          if (cause != CAUSE_LOS) error($sformatf("relock cause %0d, expected loss of signal", cause));
          if (count != relocks + 1) error($sformatf("SEQ_RELOCKS %0d, expected %0d", count, relocks + 1));
          run(2000);
          read_state(state, cause);
          if (state != SEQ_WAIT_SIGNAL)
            error($sformatf("sequencer in %s while the signal is cut", state_name(state)));
          tb_octal_los(index, 0);
          info("signal back");
          start   = cycle;
          relocks = count;
        end
        HIT_RELOCK: begin
          info("SEQ_CMD.RELOCK");
          write_reg(SEQ_CMD, RELOCK);
          read_state(state, cause);
          read_reg(SEQ_RELOCKS, count);
          if (cause != CAUSE_HOST) error($sformatf("relock cause %0d, expected the command", cause));
          if (count != relocks + 1) error($sformatf("SEQ_RELOCKS %0d, expected %0d", count, relocks + 1));
          relocks = count;
        end
        default: ;
      endcase

      wait_lock(start, $sformatf("after %s", kind.name()), locked);
      if (locked) begin
        run(200);
        measure_data($sformatf("after %s", kind.name()));
        check_prbs($sformatf("after %s", kind.name()));
      end
      write_reg(IRQ_STATUS, IRQ_ALL);
      read_reg(SEQ_RELOCKS, relocks);
      watch_irq();
      if (cycle > deadline)
        error($sformatf("recovery from %s took until cycle %0d, past %0d", kind.name(), cycle,
                        deadline));
    endtask

    // -------------------------------------------------------------------------
    // Script
    // -------------------------------------------------------------------------
    task run_script();
      bit          locked;
      longint      enable_cycle;
      int unsigned lock_time;
      int          mine;
      longint      hit_at;
      longint      last = octal_plan::end_cycle() - 400;

      open_channel();
      info($sformatf("profile %s at %.2f dB, %.0f ppm, start phase %.3f UI, seed %0d",
                     tb_octal_profile_name(profile), snr_db, ppm, start_phase, seed));
      reset_lane();
      program_host();
      info($sformatf("scale %0d, MLSE-mode shadow at alpha %0d/256, target scale %0d", scale, alpha,
                     target_scale));
      write_reg(CTRL, LANE_EN | OUT_EN | PRBS_EN);
      enable_cycle = access_cycle;
      wait_lock(enable_cycle, "acquisition", locked);
      read_reg(SEQ_LOCK_TIME, lock_time);
      info($sformatf("SEQ_LOCK_TIME %0d", lock_time));

      if (octal_plan::calibrate) begin
        start_cal();
        run(octal_plan::cal_cycles);
        check_cal();
      end
      run(200);
      measure_data("after lock");
      check_prbs("after lock");
      write_reg(IRQ_STATUS, IRQ_ALL);
      write_reg(IRQ_ENABLE, IRQ_UPSET);
      read_reg(SEQ_RELOCKS, relocks);
      watch_irq();
      if (cycle >= octal_plan::phase_two)
        error($sformatf("bring-up ran to cycle %0d, past the start of the disturbances at %0d",
                        cycle, octal_plan::phase_two));

      // Both runs follow one schedule up to the lane's own disturbance, so
      // the undisturbed run checks the lane at the same cycles.
      mine = -1;
      for (int h = 0; h < octal_plan::hits && mine < 0; h++)
        if (octal_plan::hit_lane[h] == index) mine = h;
      hit_at = octal_plan::disturb && mine >= 0 ? octal_plan::hit_cycle(mine) : last;
      for (longint at = octal_plan::phase_two; at < last && at < hit_at;
           at += octal_plan::observe_gap) begin
        run_until(at);
        observe($sformatf("at%0d", at));
      end
      if (hit_at < last) begin
        run_until(hit_at);
        hit(octal_plan::hit_kind[mine], last);
      end
      run_until(last);
      observe("end");
      check_prbs("to the end");
      run_until(octal_plan::end_cycle());
    endtask
  endclass
