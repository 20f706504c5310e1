// =============================================================================
// tb_ber_pkg.sv : lane BER in MLSE mode against the float receiver
// =============================================================================

`timescale 1ns / 10ps

package tb_ber_pkg;

  import dm_pkg::*;
  import tb_lane_pkg::*;

  // ---------------------------------------------------------------------------
  // DPI: double-precision receiver and lane level table
  // ---------------------------------------------------------------------------
  import "DPI-C" function int tb_float_open(input int lanes, input int cursor, input real alpha,
                                            input int precoder);
  import "DPI-C" function void tb_float_restart();
  import "DPI-C" function int tb_float_train_apply();
  import "DPI-C" function int tb_float_delay();
  import "DPI-C" function int tb_float_feed(input longint tag, input longint first,
                                            input int train, output longint decided_tag,
                                            output int errors);
  import "DPI-C" function void tb_ber_level_clear();
  import "DPI-C" function int tb_ber_level_add(input longint first, input bit [Y_BITS-1:0] y);
  import "DPI-C" function longint tb_ber_level_count(input int index);
  import "DPI-C" function int tb_ber_level_entry(input int index);
  import "DPI-C" function int tb_chan_design_target(input int cursor, input real alpha);
  import "DPI-C" function int tb_chan_design_entry(input int index);

  // Eight-state receiver and the two-tap design of the lane
  import "DPI-C" function int tb_float_open8(input int lanes, input int cursor, input real alpha,
                                             input real beta, input int precoder);
  import "DPI-C" function int tb_chan_design_target2(input int cursor, input real alpha,
                                                     input real beta);
  import "DPI-C" function int tb_chan_design2_coef(input int tap);
  import "DPI-C" function int tb_chan_design2_scale();
  import "DPI-C" function int tb_chan_design2_entry(input int index);

  localparam int WORD_BYTES    = APB_DATA_W / 8;
  localparam int EARLY_TAP_AT  = INGRESS_LATENCY + FFE_LATENCY + 1;

  // ---------------------------------------------------------------------------
  // One BER run of the lane against the double-precision receiver
  // ---------------------------------------------------------------------------
  class tb_ber_test;
    tb_env       env;
    lane_vif_t   vif;

    // Settings. SHIFT stays at 3 on purpose: at 2 the branch metric reaches
    // its 2047 cap once |y - T| passes 90, which ties both candidates near a
    // threshold when L is above about 90 (short and jittery at alpha 0).
    string       points_file   = WIDE_BUILD ? "dv/tests/cases/snr_points_8.txt" :
                                              "dv/tests/cases/snr_points.txt";
    int          cursor        = 8;
    int          slicer_margin = 16;
    int          mlse_shift    = 3;
    int          mlse_margin   = 64;
    bit          use_mlse      = 1;
    longint      train_symbols = 400000;
    longint      symbols       = 2000000;
    real         ratio_limit   = 1.5;
    real         model_low     = 0.3e-4;
    real         model_high    = 3.0e-4;

    // Registers and fields from the C header
    int          CTRL, DP_CTRL, UPDATE, SLICER_CFG, COEF_CMD, SHADOW_CURSOR, SHADOW_COEF;
    int          MLSE_CTRL, MLSE_CFG, LEVEL_CTRL, LEVEL_TABLE, LEVEL_INIT, ADAPT_INIT;
    int unsigned COEF_MASK, ENTRY_MASK, THR_DERIVED, PATH_MLSE, APPLY;

    // Run state
    int          profile;
    real         snr_db;
    real         alpha;
    int          alpha_code;
    real         beta;
    int          beta_code;
    real         point_ber;

    // Set by the host bring-up below. A test with its own bring-up leaves it
    // clear, so both level tables are trained as before.
    bit          host_target;
    int          scale;
    int          target_scale;
    int          delta;
    longint      switch_vector;
    longint      measure_start;
    longint      measure_end;
    int          lane_errors[longint];
    int          model_errors[longint];
    longint      other_path;
    longint      out_of_history;

    // Result of the run
    longint      counted_symbols;
    real         measured_ber;
    real         samples_ber;

    function new(tb_env env);
      this.env = env;
      vif      = env.vif;
      void'($value$plusargs("MLSE_SHIFT=%d", mlse_shift));
    endfunction

    function int need(string name);
      int address = tb_reg_addr(name);
      if (address < 0) tb_log::error($sformatf("register %s missing from the header", name));
      return address;
    endfunction

    function int unsigned need_field(string name);
      if (tb_field_lsb(name) < 0)
        tb_log::error($sformatf("field %s missing from the header", name));
      return tb_field_mask(name);
    endfunction

    function void load_registers();
      CTRL          = need("CTRL");
      DP_CTRL       = need("DP_CTRL");
      UPDATE        = need("UPDATE");
      SLICER_CFG    = need("SLICER_CFG");
      COEF_CMD      = need("COEF_CMD");
      SHADOW_CURSOR = need("SHADOW_CURSOR");
      SHADOW_COEF   = need("SHADOW_COEF");
      MLSE_CTRL     = need("MLSE_CTRL");
      MLSE_CFG      = need("MLSE_CFG");
      LEVEL_CTRL    = need("LEVEL_CTRL");
      LEVEL_TABLE   = need("LEVEL_TABLE");
      LEVEL_INIT    = need("LEVEL_INIT");
      ADAPT_INIT    = need("ADAPT_INIT");
      COEF_MASK     = need_field("COEF.COEF");
      ENTRY_MASK    = need_field("LEVEL_TABLE.ENTRY");
      THR_DERIVED   = need_field("DP_CTRL.THR_DERIVED");
      PATH_MLSE     = need_field("DP_CTRL.PATH_MLSE");
      APPLY         = need_field("UPDATE.APPLY");
    endfunction

    // First transmitted symbol of the vector the lane took in a cycle
    virtual function longint first_symbol(longint vector);
      if (!env.adc.chan_vector.exists(vector)) return -1;
      return env.adc.chan_vector[vector] * LANES + env.adc.symbol_offset[vector] + delta;
    endfunction

    // -------------------------------------------------------------------------
    // SNR point of the profile
    // -------------------------------------------------------------------------
    // The alpha of the line goes to the alpha member, and its model BER,
    // where the line has one, to point_ber. The eight-state file has a beta
    // column after alpha.
    function bit read_point(int profile, output real snr);
      int    file;
      string line;
      int    number;
      string name;
      real   value;
      real   point_alpha;
      real   point_beta;
      real   ber;
      int    fields;
      bit    found = 0;

      file = $fopen(points_file, "r");
      if (file == 0) begin
        tb_log::error($sformatf("cannot open %s", points_file));
        return 0;
      end
      while (!found && $fgets(line, file)) begin
        if (line.len() == 0 || line.substr(0, 0) == "#") continue;
        if (WIDE_BUILD) begin
          fields = $sscanf(line, "%d %s %f %f %f %f", number, name, value, point_alpha,
                           point_beta, ber);
          if (fields < 5) continue;
          fields--;
        end else begin
          fields = $sscanf(line, "%d %s %f %f %f", number, name, value, point_alpha, ber);
          if (fields < 4) continue;
        end
        if (number != profile) continue;
        if (name != tb_chan_name(profile))
          tb_log::error($sformatf("%s names profile %0d %s, the channel calls it %s",
                                  points_file, profile, name, tb_chan_name(profile)));
        snr       = value;
        alpha     = point_alpha;
        beta      = WIDE_BUILD ? point_beta : 0.0;
        point_ber = fields == 5 ? ber : 0.0;
        found     = 1;
      end
      $fclose(file);
      if (!found) tb_log::error($sformatf("no SNR for profile %0d in %s", profile, points_file));
      if (found && (alpha < 0.0 || alpha > 1.0))
        tb_log::error($sformatf("alpha %.4f of profile %0d out of range", alpha, profile));
      if (found && (beta < -0.5 || beta >= 0.5))
        tb_log::error($sformatf("beta %.4f of profile %0d out of range", beta, profile));
      return found && snr > 0.0;
    endfunction

    // -------------------------------------------------------------------------
    // Bring-up on the slicer path
    // -------------------------------------------------------------------------
    virtual task bring_up(int unsigned seed);
      int coef[TAPS];

      if (tb_chan_open(profile, seed, LANES) != 0)
        tb_log::error($sformatf("channel profile %0d did not open", profile));
      tb_chan_set_snr(snr_db);
      env.reset_both();

      if (tb_chan_design(cursor) != 0) tb_log::error("channel FFE design failed");
      for (int k = 0; k < TAPS; k++) coef[k] = tb_chan_design_coef(k);
      scale = tb_chan_design_scale();
      for (int k = 0; k < TAPS; k++)
        env.write(SHADOW_COEF + WORD_BYTES * k, coef[k] & COEF_MASK);
      env.write(SHADOW_CURSOR, tb_regs::field("CURSOR.CURSOR", cursor));
      env.write(COEF_CMD, tb_regs::field("COEF_CMD.COMMIT"));

      env.write(SLICER_CFG, tb_regs::field("SLICER_CFG.SCALE", scale) |
                tb_regs::field("SLICER_CFG.MARGIN", slicer_margin));
      env.write(DP_CTRL, THR_DERIVED);
      env.write(UPDATE, APPLY);
      env.write(CTRL, tb_regs::field("CTRL.LANE_EN") | tb_regs::field("CTRL.OUT_EN") |
                tb_regs::field("CTRL.PRBS_EN") | tb_regs::field("CTRL.HOST_LOCK"));

      // The symbol delta of the decoded data comes from the scoreboard's
      // alignment on the first clean beat
      env.sb.check_data = 1;
      for (int i = 0; i < 4 * LANE_LATENCY && !env.sb.data_aligned; i++) env.step();
      if (!env.sb.data_aligned) tb_log::error("decoded data never aligned with the transmitter");
      delta       = env.sb.data_delta;
      host_target = 1;
    endtask

    // -------------------------------------------------------------------------
    // Host-loaded MLSE target
    // -------------------------------------------------------------------------
    // The slicer bring-up keeps the full-response FFE, since the slicer
    // cannot decide a 1 + alpha D output. Before the path switch the host
    // loads the design for the model's alpha: taps, level table, and the
    // scale and alpha of ADAPT_INIT and LEVEL_INIT.
    task load_target();
      int    coef[TAPS];
      string text = "";

      if (WIDE_BUILD) begin
        load_target2();
        return;
      end
      if (tb_chan_design_target(cursor, alpha) != 0) tb_log::error("target FFE design failed");
      for (int k = 0; k < TAPS; k++) coef[k] = tb_chan_design_coef(k);
      target_scale = tb_chan_design_scale();
      alpha_code   = int'($floor(256.0 * alpha + 0.5));
      for (int k = 0; k < TAPS; k++)
        env.write(SHADOW_COEF + WORD_BYTES * k, coef[k] & COEF_MASK);
      env.write(SHADOW_CURSOR, tb_regs::field("CURSOR.CURSOR", cursor));
      env.write(COEF_CMD, tb_regs::field("COEF_CMD.COMMIT"));

      env.write(ADAPT_INIT, tb_regs::field("ADAPT_INIT.SCALE", target_scale) |
                tb_regs::field("ADAPT_INIT.ALPHA", alpha_code));
      env.write(LEVEL_INIT, tb_regs::field("LEVEL_INIT.SCALE", target_scale) |
                tb_regs::field("LEVEL_INIT.ALPHA", alpha_code));
      env.write(LEVEL_CTRL, tb_regs::field("LEVEL_CTRL.FREEZE"));
      for (int i = 0; i < LEVEL_ENTRIES; i++) begin
        env.write(LEVEL_TABLE + WORD_BYTES * i, tb_chan_design_entry(i) & ENTRY_MASK);
        text = {text, $sformatf(" %0d", tb_chan_design_entry(i))};
      end
      tb_log::info($sformatf("target alpha %.4f (%0d), scale %0d, level table (1/64 LSB):%s",
                             alpha, alpha_code, target_scale, text));
    endtask

    // The eight-state build takes the two-tap design for the alpha and beta of
    // the point, its 64-entry table through LEVEL_WIDE and BETA beside ALPHA
    task load_target2();
      int          coef[TAPS];
      int          entry;
      int unsigned beta_field;
      string       text = "";

      if (tb_chan_design_target2(cursor, alpha, beta) != 0)
        tb_log::error("two-tap target FFE design failed");
      for (int k = 0; k < TAPS; k++) coef[k] = tb_chan_design2_coef(k);
      target_scale = tb_chan_design2_scale();
      alpha_code   = int'($floor(256.0 * alpha + 0.5));
      beta_code    = int'($floor(256.0 * beta + 0.5));
      beta_field   = (beta_code << BETA_LSB) & BETA_MASK;
      for (int k = 0; k < TAPS; k++)
        env.write(SHADOW_COEF + WORD_BYTES * k, coef[k] & COEF_MASK);
      env.write(SHADOW_CURSOR, tb_regs::field("CURSOR.CURSOR", cursor));
      env.write(COEF_CMD, tb_regs::field("COEF_CMD.COMMIT"));

      env.write(ADAPT_INIT, tb_regs::field("ADAPT_INIT.SCALE", target_scale) |
                tb_regs::field("ADAPT_INIT.ALPHA", alpha_code) | beta_field);
      env.write(LEVEL_INIT, tb_regs::field("LEVEL_INIT.SCALE", target_scale) |
                tb_regs::field("LEVEL_INIT.ALPHA", alpha_code) | beta_field);
      env.write(LEVEL_CTRL, tb_regs::field("LEVEL_CTRL.FREEZE"));
      for (int i = 0; i < TABLE_ENTRIES; i++) begin
        entry = tb_chan_design2_entry(i);
        env.write(tb_regs::table_entry(i), entry & ENTRY_MASK);
        text = {text, $sformatf(" %0d", entry)};
      end
      tb_log::info($sformatf("target alpha %.4f (%0d), beta %.4f (%0d), scale %0d, level table (1/64 LSB):%s",
                             alpha, alpha_code, beta, beta_code, target_scale, text));
    endtask

    // -------------------------------------------------------------------------
    // Level tables from a training segment
    // -------------------------------------------------------------------------
    // The lane table is measured on its own early-tap y and the model table
    // on its own FFE output, both against the transmitted symbols.
    task train();
      longint vectors = (train_symbols + LANES - 1) / LANES;
      longint tag;
      longint decided;
      longint first;
      int     errors;

      tb_ber_level_clear();
      tb_float_restart();
      for (longint i = 0; i < vectors + EARLY_TAP_AT; i++) begin
        env.step();
        tag = env.cycle - 1;
        void'(tb_float_feed(tag, first_symbol(tag), 1, decided, errors));
        if (vif.early_valid) begin
          first = first_symbol(tag - EARLY_TAP_AT);
          if (first < 0 || tb_ber_level_add(first, vif.early_y) != 0)
            tb_log::error($sformatf("early tap of vector %0d has no transmitted symbols",
                                    tag - EARLY_TAP_AT));
        end
      end
      if (tb_float_train_apply() != 0) tb_log::error("model level table has untrained entries");
      for (int i = 0; i < LEVEL_ENTRIES; i++)
        if (tb_ber_level_count(i) == 0)
          tb_log::error($sformatf("lane level entry %0d saw no symbol", i));
    endtask

    virtual task load_levels();
      string text = "";
      for (int i = 0; i < LEVEL_ENTRIES; i++) begin
        env.write(LEVEL_TABLE + WORD_BYTES * i, tb_ber_level_entry(i) & ENTRY_MASK);
        text = {text, $sformatf(" %0d", tb_ber_level_entry(i))};
      end
      env.write(LEVEL_CTRL, tb_regs::field("LEVEL_CTRL.FREEZE"));
      tb_log::info($sformatf("level table (1/64 LSB):%s", text));
    endtask

    // -------------------------------------------------------------------------
    // Path switch
    // -------------------------------------------------------------------------
    task switch_path();
      if (use_mlse) begin
        env.write(MLSE_CFG, tb_regs::field("MLSE_CFG.SHIFT", mlse_shift) |
                  tb_regs::field("MLSE_CFG.MARGIN", mlse_margin));
        env.write(UPDATE, APPLY);
        env.write(MLSE_CTRL, tb_regs::field("MLSE_CTRL.ENABLE"));
        env.run(LANE_LATENCY + 1);
        env.write(DP_CTRL, THR_DERIVED | PATH_MLSE);
      end
      env.write(UPDATE, APPLY);
      switch_vector = env.apb.access_cycle + APPLY_DELAY;
    endtask

    // -------------------------------------------------------------------------
    // Measurement
    // -------------------------------------------------------------------------
    // The model restarts here, since it missed the vectors of the register
    // writes. Its first decided vectors are left out with the path switch.
    task measure();
      longint vectors = (symbols + LANES - 1) / LANES;
      longint restart;
      longint tag;
      longint vector;
      longint decided;
      int     errors;
      int     settle = tb_float_delay() + 4;

      tb_float_restart();
      restart       = env.cycle;
      measure_start = switch_vector > restart + settle ? switch_vector : restart + settle;
      measure_end   = measure_start + vectors;

      while (env.cycle < measure_end + LANE_LATENCY + settle) begin
        env.step();
        tag = env.cycle - 1;
        if (tb_float_feed(tag, first_symbol(tag), 0, decided, errors) &&
            decided >= measure_start && decided < measure_end) begin
          if (errors < 0) out_of_history++;
          else model_errors[decided] = errors;
        end

        if (!env.sink.accepted) continue;
        vector = tag - LANE_LATENCY;
        if (vector < measure_start || vector >= measure_end) continue;
        if (use_mlse && !env.sink.last.tuser[LANES+TUSER_PATH]) other_path++;
        errors = first_symbol(vector) < 0 ? -1 :
            tb_chan_bit_errors(first_symbol(vector), env.sink.last.tdata);
        if (errors < 0) out_of_history++;
        else lane_errors[vector] = errors;
      end
    endtask

    // -------------------------------------------------------------------------
    // Entry
    // -------------------------------------------------------------------------
    task run(int profile);
      int unsigned seed = 1;
      longint      vectors;
      longint      counted;
      longint      lane_total;
      longint      model_total;
      longint      missing;
      real         lane_ber;
      real         model_ber;
      real         ratio;
      string       path;

      this.profile = profile;
      void'($value$plusargs("SEED=%d", seed));
      load_registers();
      if (!read_point(profile, snr_db)) return;

      bring_up(seed);
      if ((WIDE_BUILD ? tb_float_open8(LANES, cursor, alpha, beta, 0) :
                        tb_float_open(LANES, cursor, alpha, 0)) != 0) begin
        tb_log::error("double-precision receiver did not open");
        return;
      end

      // The eight-state receiver keeps the table of its design, so it has no
      // training segment
      if (host_target) begin
        if (use_mlse) load_target();
      end else begin
        if (!WIDE_BUILD) train();
        if (use_mlse) load_levels();
      end
      switch_path();
      measure();

      // Totals over the vectors both receivers decided
      for (longint v = measure_start; v < measure_end; v++) begin
        if (lane_errors.exists(v) && model_errors.exists(v)) begin
          vectors++;
          lane_total += lane_errors[v];
          model_total += model_errors[v];
        end else missing++;
      end
      counted   = vectors * LANES;
      lane_ber  = counted ? real'(lane_total) / real'(2 * counted) : 1.0;
      model_ber = counted ? real'(model_total) / real'(2 * counted) : 0.0;
      ratio     = model_total ? real'(lane_total) / real'(model_total) : 0.0;
      path      = use_mlse ? "MLSE" : "slicer";

      counted_symbols = counted;
      measured_ber    = lane_ber;
      samples_ber     = model_ber;

      tb_log::figure($sformatf("BER profile %0d %s: SNR %.2f dB, %0d symbols, lane %0d errors BER %.3e, model %0d errors BER %.3e, ratio %.3f",
                               profile, tb_chan_name(profile), snr_db, counted, lane_total,
                               lane_ber, model_total, model_ber, ratio));
      if (host_target && WIDE_BUILD)
        tb_log::figure($sformatf("BER profile %0d %s: path %s, eight states, alpha %.4f, beta %.4f, level scale %0d, SHIFT %0d, MARGIN %0d, host-loaded design, cursor %0d",
                                 profile, tb_chan_name(profile), path, alpha, beta, target_scale,
                                 mlse_shift, mlse_margin, cursor));
      else if (host_target)
        tb_log::figure($sformatf("BER profile %0d %s: path %s, alpha %.4f, level scale %0d, SHIFT %0d, MARGIN %0d, host-loaded design, cursor %0d",
                                 profile, tb_chan_name(profile), path, alpha, target_scale,
                                 mlse_shift, mlse_margin, cursor));
      else
        tb_log::figure($sformatf("BER profile %0d %s: path %s, model alpha %.4f, level scale %0d, SHIFT %0d, MARGIN %0d, %0d training symbols, cursor %0d",
                                 profile, tb_chan_name(profile), path, alpha, scale, mlse_shift,
                                 mlse_margin, train_symbols, cursor));

      // Checks
      if (!use_mlse) tb_log::info("MLSE path not used, the lane figure is the slicer's");
      if (counted < symbols)
        tb_log::error($sformatf("only %0d symbols counted, %0d needed", counted, symbols));
      if (missing)
        tb_log::error($sformatf("%0d vectors of the window missing from the lane or the model",
                                missing));
      if (out_of_history)
        tb_log::error($sformatf("%0d vectors outside the transmitted history", out_of_history));
      if (other_path)
        tb_log::error($sformatf("%0d beats of the window not decided by the MLSE", other_path));
      if (model_total == 0 || lane_ber > ratio_limit * model_ber)
        tb_log::error($sformatf("lane BER %.3e above %.2f times the model's %.3e", lane_ber,
                                ratio_limit, model_ber));
      if (model_ber < model_low || model_ber > model_high)
        tb_log::error($sformatf("model BER %.3e outside %.1e to %.1e, SNR point stale", model_ber,
                                model_low, model_high));
    endtask
  endclass

endpackage
