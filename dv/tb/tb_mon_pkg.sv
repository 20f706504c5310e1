// =============================================================================
// tb_mon_pkg.sv : lane tests of the monitor
// =============================================================================

`timescale 1ns / 10ps

package tb_mon_pkg;

  import dm_pkg::*;
  import tb_lane_pkg::*;
  import tb_ber_pkg::*;
  import tb_loops_pkg::*;

  // ---------------------------------------------------------------------------
  // DPI: monitor of the bit-true model
  // ---------------------------------------------------------------------------
  import "DPI-C" function int unsigned tb_mon_model_bin(input int bin);
  import "DPI-C" function int tb_mon_model_merges();
  import "DPI-C" function void tb_mon_model_deposit(
    input int index,
    input int unsigned value
  );

  // ---------------------------------------------------------------------------
  // Monitor registers
  // ---------------------------------------------------------------------------
  localparam int ADDR_MON_CMD     = 'ha00;
  localparam int ADDR_HIST_CFG    = 'ha04;
  localparam int ADDR_HIST_POS    = 'ha08;
  localparam int ADDR_HIST_STATUS = 'ha0c;
  localparam int ADDR_HIST_INDEX  = 'ha10;
  localparam int ADDR_HIST_DATA   = 'ha14;
  localparam int ADDR_SNR_CFG     = 'ha20;
  localparam int ADDR_SNAP        = 'ha40;
  localparam int ADDR_SNR_RESULT  = 'ha74;

  localparam int unsigned CMD_SNAPSHOT   = 32'h1;
  localparam int unsigned CMD_CLEAR      = 32'h2;
  localparam int unsigned CMD_HIST_START = 32'h4;

  localparam int unsigned HIST_CFG_MASK  = 32'h001f_73ff;
  localparam int unsigned HIST_POS_MASK  = 32'h00ff_ffff;
  localparam int unsigned SNR_CFG_MASK   = 32'h0000_001f;
  localparam int unsigned HIST_CFG_RESET = 32'h0010_2200;
  localparam int unsigned HIST_POS_RESET = 32'h0001_ff00;
  localparam int unsigned SNR_CFG_RESET  = 32'h0000_0010;

  // Other lane registers used here
  localparam int ADDR_ADAPT_CTRL_MON = 'h500;
  localparam int ADDR_ADAPT_INIT_MON = 'h504;
  localparam int ADDR_ADAPT_TARGET   = 'h508;
  localparam int ADDR_SEQ_CTRL_MON   = 'h600;
  localparam int ADDR_SEQ_RELOCKS    = 'h618;
  localparam int ADDR_SEQ_CMD_MON    = 'h61c;

  // ---------------------------------------------------------------------------
  // Counters and histogram
  // ---------------------------------------------------------------------------
  localparam int COUNTERS       = 7;
  localparam int C_VECTORS      = 0;
  localparam int C_LOW_REL      = 1;
  localparam int C_MLSE_VECTORS = 2;
  localparam int C_DISAGREE     = 3;
  localparam int C_MERGES       = 4;
  localparam int C_RELOCKS      = 5;
  localparam int C_LOS_EVENTS   = 6;
  localparam int SET_WORDS      = 12;
  localparam int W_SIGNAL_LO    = COUNTERS;
  localparam int W_SIGNAL_HI    = COUNTERS + 1;
  localparam int W_ERROR_LO     = COUNTERS + 2;
  localparam int W_ERROR_HI     = COUNTERS + 3;
  localparam int W_RESULT       = COUNTERS + 4;

  // Two reserved words (0xA50, 0xA54) split the set after DISAGREE
  localparam int ADDR_RESERVED = 'ha50;
  localparam int RESERVED_WORDS = 2;

  function automatic int set_address(int index);
    return ADDR_SNAP + 4 * (index < C_MERGES ? index : index + RESERVED_WORDS);
  endfunction

  localparam int BINS         = 256;
  localparam int CLEAR_CYCLES = 128;
  localparam int FLUSH_CYCLES = 4;
  localparam int S_IDLE       = 0;
  localparam int S_CLEAR      = 1;
  localparam int S_COLLECT    = 2;
  localparam int S_FLUSH      = 3;
  localparam int S_DONE       = 4;

  localparam int VECTOR_LAG = 3;
  localparam int EVENT_LAG  = 1;
  localparam int RESULT_LAG = 12;
  localparam int COPY_LAG   = 50;
  localparam int RING       = 64;

  localparam longint unsigned COUNT_MAX = 64'hffff_ffff;

  function automatic string counter_name(int index);
    string names[COUNTERS] = '{
        "VECTORS",
        "LOW_REL",
        "MLSE_VECTORS",
        "DISAGREE",
        "MERGES",
        "RELOCKS",
        "LOS_EVENTS"
    };
    return names[index];
  endfunction

  function automatic string state_label(int state);
    case (state)
      S_IDLE:    return "IDLE";
      S_CLEAR:   return "CLEAR";
      S_COLLECT: return "COLLECT";
      S_FLUSH:   return "FLUSH";
      S_DONE:    return "DONE";
      default:   return "?";
    endcase
  endfunction

  function automatic int unsigned hist_cfg(int base, int shift, int log2);
    return int'(base & 'h3ff) | (shift & 7) << 12 | (log2 & 'h1f) << 16;
  endfunction

  function automatic int unsigned hist_pos(int first, int last, int stride);
    return (first & 'hff) | (last & 'hff) << 8 | (stride & 'hff) << 16;
  endfunction

  function automatic int unsigned strobe_merge(int unsigned old_value, int unsigned value,
                                               bit [3:0] strb, int unsigned mask);
    int unsigned bytes = 0;
    for (int i = 0; i < 4; i++) if (strb[i]) bytes |= 32'hff << (8 * i);
    return ((old_value & ~bytes) | (value & bytes)) & mask;
  endfunction

  // Deposit request, served at the next falling edge by tb_mon_deposit
  bit          deposit_request;
  int          deposit_index;
  int unsigned deposit_value;
  bit          deposit_done;

  // ---------------------------------------------------------------------------
  // Result set of nine counters and the SNR result
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned count[COUNTERS];
    longint unsigned signal;
    longint unsigned error;
    int unsigned     windows;
    longint          samples;
    real             signal_exact;
    real             error_exact;
  } mon_set_t;

  typedef struct {
    longint          due;
    longint unsigned signal;
    longint unsigned error;
    longint          samples;
    real             signal_exact;
    real             error_exact;
  } mon_window_t;

  // ---------------------------------------------------------------------------
  // Reference of the monitor, built from the lane's ports and taps
  // ---------------------------------------------------------------------------
  // Runs beside the test and sees every cycle once, after the scoreboard has
  // evaluated it. Register accesses are taken from the bus as they complete,
  // so the reference follows every access without help from the test.
  class tb_mon_ref;
    tb_env             env;
    lane_vif_t         vif;
    longint            last_cycle    = -1;

    // Registers
    int unsigned       hist_cfg_reg  = HIST_CFG_RESET;
    int unsigned       hist_pos_reg  = HIST_POS_RESET;
    int unsigned       snr_cfg_reg   = SNR_CFG_RESET;
    int unsigned       snr_cfg_seen  = SNR_CFG_RESET;
    int                hist_index;

    // Histogram
    int                state;
    int                timer;
    longint unsigned   bin_count[BINS];
    int                base;
    int                shift;
    longint            remaining;
    int                first;
    int                last;
    int                stride;
    int                position;
    longint            start_cycle   = -1;
    longint            last_sample   = -1;
    longint            samples_taken;
    int                state_at[longint];
    int unsigned       data_at[longint];

    // SNR estimate
    int                snr_position  = 1;
    int                snr_log2;
    longint            snr_count;
    longint unsigned   signal_sum;
    longint unsigned   error_sum;
    real               signal_exact;
    real               error_exact;
    mon_window_t       pending[$];
    int                scale_now;
    int                alpha_now;
    longint            windows_done;

    // Counters, increments kept by the edge that takes them
    mon_set_t          live;
    mon_set_t          snap;
    longint unsigned   vector_incr[8][COUNTERS];
    longint unsigned   event_incr[8][COUNTERS];
    longint            lost[COUNTERS];
    longint            reset_cycle   = -1;

    // Early tap kept for the copy of the late tap
    bit                early_valid[RING];
    longint            early_cycle[RING];
    bit [SYM_BITS-1:0] early_sym[RING];

    // Events from the model and the status line
    int unsigned       relocks_seen;
    bit                relock_next;
    bit                los_prev      = 1;
    longint            los_events[$];
    longint            relock_inputs[$];

    function new(tb_env env);
      this.env = env;
      vif      = env.vif;
      clear_set(live);
      clear_set(snap);
    endfunction

    function void clear_set(ref mon_set_t set);
      foreach (set.count[i]) set.count[i] = 0;
      set.signal       = 0;
      set.error        = 0;
      set.windows      = 0;
      set.samples      = 0;
      set.signal_exact = 0.0;
      set.error_exact  = 0.0;
    endfunction

    task run();
      forever begin
        @(negedge vif.clk);
        #0.7;
        if (env.cycle - 1 == last_cycle) continue;
        if (last_cycle >= 0 && env.cycle - 1 != last_cycle + 1)
          tb_log::error($sformatf("monitor reference skipped cycles %0d to %0d", last_cycle + 1,
                                  env.cycle - 2));
        last_cycle = env.cycle - 1;
        on_cycle(last_cycle);
      end
    endtask

    // -------------------------------------------------------------------------
    // One cycle
    // -------------------------------------------------------------------------
    function void on_cycle(longint c);
      bit snapshot_req = 0;
      bit clear_req    = 0;
      bit start_req    = 0;
      bit rst          = vif.rst_n;

      // A write or presetn in this cycle changes SNR_CFG only at the edge
      // ending it, so a window opening in this cycle takes the old value.
      snr_cfg_seen = snr_cfg_reg;
      if (!vif.presetn) begin
        hist_cfg_reg = HIST_CFG_RESET;
        hist_pos_reg = HIST_POS_RESET;
        snr_cfg_reg  = SNR_CFG_RESET;
      end
      if (!rst) lane_reset(c);
      state_at[c] = state;
      if (state_at.exists(c - 4096)) state_at.delete(c - 4096);
      if (data_at.exists(c - 4096)) data_at.delete(c - 4096);

      if (deposit_done) begin
        live.count[deposit_index] = deposit_value;
        deposit_done = 0;
      end

      // APB access completed in this cycle, as seen on the bus
      if (vif.psel && vif.penable && vif.pready && !vif.pslverr) begin
        if (vif.pwrite) begin
          case (int'(vif.paddr))
            ADDR_MON_CMD: begin
              if (vif.pstrb[0]) begin
                snapshot_req = (vif.pwdata & CMD_SNAPSHOT) != 0;
                clear_req    = (vif.pwdata & CMD_CLEAR) != 0;
                start_req    = (vif.pwdata & CMD_HIST_START) != 0;
              end
            end
            ADDR_HIST_CFG:
            hist_cfg_reg = strobe_merge(hist_cfg_reg, vif.pwdata, vif.pstrb, HIST_CFG_MASK);
            ADDR_HIST_POS:
            hist_pos_reg = strobe_merge(hist_pos_reg, vif.pwdata, vif.pstrb, HIST_POS_MASK);
            ADDR_SNR_CFG:
            snr_cfg_reg = strobe_merge(snr_cfg_reg, vif.pwdata, vif.pstrb, SNR_CFG_MASK);
            ADDR_HIST_INDEX: hist_index = strobe_merge(hist_index, vif.pwdata, vif.pstrb, 'hff);
            default: ;
          endcase
        end else if (int'(vif.paddr) == ADDR_HIST_DATA) begin
          data_at[c] = state == S_DONE ? int'(bin_count[hist_index]) : 0;
          hist_index = (hist_index + 1) % BINS;
        end
      end
      if (!rst) begin
        next_inputs(c);
        return;
      end

      // Edge ending cycle c
      if (snapshot_req) snap = live;
      count_edge(c, clear_req);
      result_edge(c);
      if (vif.late_valid) begin
        count_late(c);
        snr_sample(c);
      end
      count_events(c);
      hist_edge(c, start_req);
      keep_early(c);
      next_inputs(c);
    endfunction

    function void lane_reset(longint c);
      reset_cycle  = c;
      state        = S_IDLE;
      hist_index   = 0;
      snr_position = 1;
      snr_count    = 0;
      signal_sum   = 0;
      error_sum    = 0;
      signal_exact = 0.0;
      error_exact  = 0.0;
      pending.delete();
      clear_set(live);
      clear_set(snap);
      for (longint e = c; e <= c + VECTOR_LAG; e++) begin
        foreach (vector_incr[0][i]) vector_incr[e%8][i] = 0;
      end
      for (longint e = c; e <= c + EVENT_LAG; e++) begin
        foreach (event_incr[0][i]) event_incr[e%8][i] = 0;
      end
    endfunction

    // Target of the next cycle, and relock and LOS lines as the model has
    // them after this cycle
    function void next_inputs(longint c);
      int unsigned relocks = tb_bt_seq_relocks();
      bit          los     = tb_bt_los();
      scale_now = tb_bt_target_scale();
      alpha_now = tb_bt_target_alpha();
      if (relock_next && vif.rst_n) add_event(c, C_RELOCKS, 1);
      if (relock_next) relock_inputs.push_back(c);
      relock_next  = relocks != relocks_seen;
      relocks_seen = relocks;
      if (los && !los_prev) begin
        los_events.push_back(c);
        if (vif.rst_n) add_event(c, C_LOS_EVENTS, 1);
      end
      los_prev = los;
    endfunction

    // -------------------------------------------------------------------------
    // Counters
    // -------------------------------------------------------------------------
    function void add_event(longint c, int index, longint unsigned amount);
      event_incr[(c+EVENT_LAG)%8][index] += amount;
    endfunction

    function void add_vector(longint c, int index, longint unsigned amount);
      vector_incr[(c+VECTOR_LAG)%8][index] += amount;
    endfunction

    function void count_edge(longint c, bit clear_req);
      int slot = int'(c % 8);
      for (int i = 0; i < COUNTERS; i++) begin
        longint unsigned add = vector_incr[slot][i] + event_incr[slot][i];
        vector_incr[slot][i] = 0;
        event_incr[slot][i]  = 0;
        if (clear_req) begin
          live.count[i] = 0;
          lost[i] += add;
        end else begin
          live.count[i] += add;
          if (live.count[i] > COUNT_MAX) live.count[i] = COUNT_MAX;
        end
      end
    endfunction

    function void count_late(longint c);
      int                slot   = int'((c - COPY_LAG) % RING);
      bit                seen;
      int                low    = 0;
      int                differ = 0;
      bit [SYM_BITS-1:0] other;

      for (int p = 0; p < LANES; p++) if (!vif.late_rel[p]) low++;
      add_vector(c, C_VECTORS, 1);
      add_vector(c, C_LOW_REL, low);

      seen = vif.late_mlse && early_cycle[slot] == c - COPY_LAG && early_valid[slot] &&
          reset_cycle < c - COPY_LAG;
      if (!seen) return;
      other = early_sym[slot];
      for (int p = 0; p < LANES; p++) if (vif.late_sym[p] != other[SYM_W*p+:SYM_W]) differ++;
      add_vector(c, C_MLSE_VECTORS, 1);
      add_vector(c, C_DISAGREE, differ);
    endfunction

    function void count_events(longint c);
      int merges = tb_mon_model_merges();
      if (merges > 0) add_event(c, C_MERGES, merges);
    endfunction

    function void keep_early(longint c);
      int slot = int'(c % RING);
      early_cycle[slot] = c;
      early_valid[slot] = vif.early_valid;
      early_sym[slot]   = vif.early_sym;
    endfunction

    // -------------------------------------------------------------------------
    // SNR estimate
    // -------------------------------------------------------------------------
    function int level(int symbol);
      return 2 * symbol - 3;
    endfunction

    function void snr_sample(longint c);
      int  p      = snr_position;
      int  a      = level(int'(vif.late_sym[p]));
      int  a_prev = level(int'(vif.late_sym[p-1]));
      int  y      = $signed(vif.late_y[p]);
      int  z      = scale_now * (256 * a + alpha_now * a_prev);
      int  target = (z + 128) >>> 8;
      real exact  = real'(scale_now) * (real'(a) + real'(alpha_now) * real'(a_prev) / 256.0);

      if (snr_count == 0) begin
        snr_log2 = int'(snr_cfg_seen & SNR_CFG_MASK);
        if (snr_log2 < 4) snr_log2 = 4;
        if (snr_log2 > 24) snr_log2 = 24;
      end
      signal_sum += longint'(target * target);
      error_sum += longint'((y - target) * (y - target));
      signal_exact += exact * exact;
      error_exact += (real'(y) - exact) * (real'(y) - exact);
      snr_position = p + 1 < LANES ? p + 1 : 1;
      snr_count++;
      if (snr_count < (longint'(1) << snr_log2)) return;

      pending.push_back('{due: c + RESULT_LAG, signal: signal_sum, error: error_sum,
                        samples: snr_count, signal_exact: signal_exact, error_exact: error_exact
                        });
      snr_count    = 0;
      signal_sum   = 0;
      error_sum    = 0;
      signal_exact = 0.0;
      error_exact  = 0.0;
    endfunction

    function void result_edge(longint c);
      while (pending.size() > 0 && pending[0].due == c) begin
        live.signal       = pending[0].signal;
        live.error        = pending[0].error;
        live.samples      = pending[0].samples;
        live.signal_exact = pending[0].signal_exact;
        live.error_exact  = pending[0].error_exact;
        live.windows      = (live.windows + 1) % 65536;
        windows_done++;
        void'(pending.pop_front());
      end
    endfunction

    // -------------------------------------------------------------------------
    // Histogram
    // -------------------------------------------------------------------------
    function void hist_edge(longint c, bit start_req);
      int top = LANES - 1;
      if (start_req) begin
        state         = S_CLEAR;
        timer         = 0;
        start_cycle   = c;
        samples_taken = 0;
        foreach (bin_count[b]) bin_count[b] = 0;
        base      = $signed(10'(hist_cfg_reg & 'h3ff));
        shift     = int'((hist_cfg_reg >> 12) & 7);
        remaining = longint'(1) << ((hist_cfg_reg >> 16) & 'h1f);
        first     = int'(hist_pos_reg & 'hff);
        last      = int'((hist_pos_reg >> 8) & 'hff);
        stride    = int'((hist_pos_reg >> 16) & 'hff);
        if (first > top) first = top;
        if (last > top) last = top;
        position = first;
        return;
      end
      case (state)
        S_CLEAR: begin
          timer++;
          if (timer == CLEAR_CYCLES) state = S_COLLECT;
        end
        S_COLLECT: begin
          if (!vif.early_valid) return;
          bin_count[bin_of($signed(vif.early_y[position]))]++;
          samples_taken++;
          position = position + stride > last ? first : position + stride;
          remaining--;
          if (remaining == 0) begin
            state       = S_FLUSH;
            timer       = 0;
            last_sample = c;
          end
        end
        S_FLUSH: begin
          timer++;
          if (timer == FLUSH_CYCLES) state = S_DONE;
        end
        default: ;
      endcase
    endfunction

    // Floor division by a power of two, clipped to the bin range
    function int bin_of(int y);
      int b = (y - base) >>> shift;
      if (b < 0) return 0;
      if (b > BINS - 1) return BINS - 1;
      return b;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Monitor tests
  // ---------------------------------------------------------------------------
  class tb_mon;
    tb_env       env;
    lane_vif_t   vif;
    tb_mon_ref   ref_model;
    string       test;
    int unsigned seed;

    // Field masks from the register header
    int unsigned LANE_EN, OUT_EN, PRBS_EN, HOST_LOCK, THR_DERIVED, PATH_MLSE, APPLY;
    int unsigned COMMIT, PUBLISH, ST_LOS, MLSE_ENABLE, LEVEL_INIT_CMD;

    int          coef[TAPS];
    int          scale;
    int          dp_ctrl;
    longint      release_cycle;
    int          checks;
    int unsigned words[SET_WORDS];
    real         db_worst;
    int          db_checked;

    function new(tb_env env);
      this.env = env;
      vif      = env.vif;
      seed     = 1;
      void'($value$plusargs("SEED=%d", seed));
      LANE_EN        = tb_field_mask("CTRL.LANE_EN");
      OUT_EN         = tb_field_mask("CTRL.OUT_EN");
      PRBS_EN        = tb_field_mask("CTRL.PRBS_EN");
      HOST_LOCK      = tb_field_mask("CTRL.HOST_LOCK");
      THR_DERIVED    = tb_field_mask("DP_CTRL.THR_DERIVED");
      PATH_MLSE      = tb_field_mask("DP_CTRL.PATH_MLSE");
      APPLY          = tb_field_mask("UPDATE.APPLY");
      COMMIT         = tb_field_mask("COEF_CMD.COMMIT");
      PUBLISH        = tb_field_mask("COEF_CMD.PUBLISH");
      ST_LOS         = tb_field_mask("STATUS.LOS");
      MLSE_ENABLE    = tb_field_mask("MLSE_CTRL.ENABLE");
      LEVEL_INIT_CMD = tb_field_mask("LEVEL_CMD.INIT");
    endfunction

    // -------------------------------------------------------------------------
    // Entry
    // -------------------------------------------------------------------------
    task run(string test);
      this.test = test;
      ref_model = new(env);
      fork
        ref_model.run();
      join_none
      case (test)
        "mon_hist":       t_hist();
        "mon_snr":        t_snr();
        "mon_counters":   t_counters();
        "mon_snapshot":   t_snapshot();
        "mon_saturation": t_saturation();
        default:          tb_log::error($sformatf("unknown test '%s'", test));
      endcase
      tb_log::figure($sformatf("%s: %0d monitor values checked against the own reference", test,
                               checks));
    endtask

    // -------------------------------------------------------------------------
    // Bring-up
    // -------------------------------------------------------------------------
    // The target is frozen at the design scale, so L and alpha change only
    // where the test asks. ADAPT_INIT and SNR_CFG are written while rst_n is
    // still low, because rst_n loads L and the first SNR window takes its
    // length from the cycle of its first sample.
    task bring_up(int profile, real snr_db = -1.0, int snr_log2 = 8, int level_scale = -1);
      if (tb_chan_open(profile, seed, LANES) != 0)
        tb_log::error($sformatf("channel profile %0d did not open", profile));
      if (snr_db > 0.0) tb_chan_set_snr(snr_db);
      if (tb_chan_design(8) != 0) tb_log::error("channel FFE design failed");
      for (int k = 0; k < TAPS; k++) coef[k] = tb_chan_design_coef(k);
      scale = tb_chan_design_scale();

      env.rst_n = 0;
      env.presetn = 0;
      env.run(4);
      env.presetn = 1;
      env.write(ADDR_ADAPT_INIT_MON, level_scale >= 0 ? level_scale : scale);
      env.write(ADDR_ADAPT_CTRL_MON, 32'h0000_84c1);
      env.write(ADDR_SNR_CFG, snr_log2);
      env.write(tb_regs::LOS_TIME, tb_regs::field("LOS_TIME.WIN_LOG2", 3) |
                                   tb_regs::field("LOS_TIME.ASSERT_COUNT", 2) |
                                   tb_regs::field("LOS_TIME.RELEASE_COUNT", 3));
      los_levels();
      env.rst_n     = 1;
      release_cycle = env.cycle;

      // Equalizer from the channel design, in the shadow and the preset bank
      for (int k = 0; k < TAPS; k++) begin
        env.write(tb_regs::SHADOW_COEF + 4 * k, coef[k] & 'h3ff);
        env.write(tb_regs::STAGING_COEF + 4 * k, coef[k] & 'h3ff);
      end
      env.write(tb_regs::SHADOW_CURSOR, 8);
      env.write(tb_regs::STAGING_CURSOR, 8);
      env.write(tb_regs::COEF_CMD, COMMIT | PUBLISH);
      env.write(tb_regs::SLICER_CFG, tb_regs::field("SLICER_CFG.SCALE", scale) |
                                     tb_regs::field("SLICER_CFG.MARGIN", 16));
      dp_ctrl = THR_DERIVED;
      env.write(tb_regs::DP_CTRL, dp_ctrl);
      env.write(tb_regs::UPDATE, APPLY);
      env.run(LANE_LATENCY + 4);
      env.write(tb_regs::CTRL, LANE_EN | OUT_EN | PRBS_EN | HOST_LOCK);
      tb_log::info($sformatf("profile %s, level scale %0d, target scale %0d", tb_chan_name(profile),
                             scale, level_scale >= 0 ? level_scale : scale));
    endtask

    // The noise of a lowered SNR can sit above the reset LOS levels, so the
    // levels are placed a third and half of the way from the noise to the
    // signal, measured while rst_n is low
    task los_levels();
      real signal = 0.0;
      real noise  = 0.0;
      int  low;
      int  high;
      repeat (64) begin
        env.step();
        signal += mean_sample();
      end
      tb_chan_set_los(1);
      env.run(8);
      repeat (64) begin
        env.step();
        noise += mean_sample();
      end
      tb_chan_set_los(0);
      env.run(8);
      signal /= 64.0;
      noise /= 64.0;
      low  = int'(noise + (signal - noise) / 3.0);
      high = int'(noise + (signal - noise) / 2.0);
      env.write(tb_regs::LOS_THRESH, tb_regs::field("LOS_THRESH.LOW", low) |
                                     tb_regs::field("LOS_THRESH.HIGH", high));
      tb_log::info($sformatf("mean |sample| %.1f with signal, %.1f without, LOS levels %0d and %0d",
                             signal, noise, low, high));
    endtask

    function real mean_sample();
      longint sum = 0;
      for (int p = 0; p < SLICES; p++) begin
        int value = $signed(env.adc.vector[SAMPLE_W*p+:SAMPLE_W]);
        sum += value < 0 ? -value : value;
      end
      return real'(sum) / SLICES;
    endfunction

    // Host MLSE mode with the level table from L and alpha. The path moves
    // once the MLSE has run for a full lane latency.
    task mlse_on(int alpha = 0);
      env.write(tb_regs::LEVEL_INIT, tb_regs::field("LEVEL_INIT.SCALE", scale) |
                                     tb_regs::field("LEVEL_INIT.ALPHA", alpha));
      env.write(tb_regs::LEVEL_CMD, LEVEL_INIT_CMD);
      env.write(tb_regs::MLSE_CTRL, MLSE_ENABLE);
      env.run(LANE_LATENCY);
      dp_ctrl |= PATH_MLSE;
      env.write(tb_regs::DP_CTRL, dp_ctrl);
      env.write(tb_regs::UPDATE, APPLY);
    endtask

    task mlse_off();
      dp_ctrl &= ~PATH_MLSE;
      env.write(tb_regs::DP_CTRL, dp_ctrl);
      env.write(tb_regs::UPDATE, APPLY);
      env.write(tb_regs::MLSE_CTRL, 0);
    endtask

    // -------------------------------------------------------------------------
    // Register helpers
    // -------------------------------------------------------------------------
    task write_at(longint access, int addr, int unsigned data);
      env.wait_apb();
      if (env.cycle >= access)
        tb_log::error($sformatf("write to 0x%03h planned for cycle %0d, already at %0d", addr,
                                access, env.cycle));
      while (env.cycle < access - 1) env.step();
      env.apb.start(1, addr, data, 4'hf);
      env.wait_apb();
      if (env.apb.access_cycle != access)
        tb_log::error($sformatf("write to 0x%03h in cycle %0d, planned %0d", addr,
                                env.apb.access_cycle, access));
    endtask

    task command(int unsigned bits, output longint cycle);
      env.write(ADDR_MON_CMD, bits);
      cycle = env.apb.access_cycle;
      if (env.apb.err) tb_log::error($sformatf("MON_CMD write 0x%0h refused", bits));
    endtask

    // The reference sees a cycle a little after the test does
    task sync();
      while (ref_model.last_cycle < env.cycle - 1) #0.1;
    endtask

    task expect_value(string what, longint unsigned seen, longint unsigned expected);
      checks++;
      if (seen != expected)
        tb_log::error($sformatf("%s: read %0d, expected %0d", what, seen, expected));
    endtask

    task read_set(output int unsigned words[SET_WORDS]);
      for (int i = 0; i < SET_WORDS; i++) begin
        env.read(set_address(i), words[i]);
        if (env.apb.err) tb_log::error($sformatf("read 0x%03h refused", set_address(i)));
      end
    endtask

    // Every readable register of the set against the reference snapshot
    task check_set(string what, output int unsigned words[SET_WORDS]);
      mon_set_t set;
      read_set(words);
      sync();
      set = ref_model.snap;
      for (int i = 0; i < COUNTERS; i++)
        expect_value($sformatf("%s, MON_%s", what, counter_name(i)), words[i], set.count[i]);
      expect_value({what, ", SNR_SIGNAL_LO"}, words[W_SIGNAL_LO], set.signal & 'hffff_ffff);
      expect_value({what, ", SNR_SIGNAL_HI"}, words[W_SIGNAL_HI], set.signal >> 32);
      expect_value({what, ", SNR_ERROR_LO"}, words[W_ERROR_LO], set.error & 'hffff_ffff);
      expect_value({what, ", SNR_ERROR_HI"}, words[W_ERROR_HI], set.error >> 32);
      expect_value({what, ", SNR_RESULT.WINDOWS"}, words[W_RESULT] >> 16, set.windows);
      check_db({what, ", SNR_RESULT.DB"}, $signed(words[W_RESULT][15:0]), set);
    endtask

    // The datasheet's bound against the exact sums, and the looser one
    // against unrounded targets where it applies
    task check_db(string what, int db, mon_set_t set);
      real exact;
      real unrounded;
      checks++;
      if (set.windows == 0 && set.signal == 0 && set.error == 0) begin
        if (db != 0) tb_log::error($sformatf("%s: %0d before any window, expected 0", what, db));
        return;
      end
      if (set.error == 0) begin
        if (db != 32767) tb_log::error($sformatf("%s: %0d with E = 0, expected 32767", what, db));
        return;
      end
      if (set.signal == 0) begin
        if (db != -32768) tb_log::error($sformatf("%s: %0d with S = 0, expected -32768", what, db));
        return;
      end
      exact = 10.0 * $log10(real'(set.signal) / real'(set.error));
      if (exact * 256.0 < 32767.0 && exact * 256.0 > -32768.0) begin
        real difference = real'(db) / 256.0 - exact;
        if (difference < 0.0) difference = -difference;
        if (difference > db_worst) db_worst = difference;
        db_checked++;
      end
      if (exact * 256.0 >= 32767.0 || exact * 256.0 <= -32768.0) begin
        if (db != (exact > 0.0 ? 32767 : -32768))
          tb_log::error($sformatf("%s: %0d, expected saturation for %.4f dB", what, db, exact));
        return;
      end
      if ((real'(db) / 256.0 - exact) > 0.01 || (exact - real'(db) / 256.0) > 0.01)
        tb_log::error($sformatf("%s: %.4f dB, exact %.4f dB (S %0d, E %0d)", what,
                                real'(db) / 256.0, exact, set.signal, set.error));
      if (set.samples >= 256 && set.error_exact >= 64.0 * set.samples) begin
        unrounded = 10.0 * $log10(set.signal_exact / set.error_exact);
        if ((real'(db) / 256.0 - unrounded) >= 0.1 || (unrounded - real'(db) / 256.0) >= 0.1)
          tb_log::error($sformatf("%s: %.4f dB, %.4f dB with unrounded targets", what,
                                  real'(db) / 256.0, unrounded));
      end
    endtask

    // -------------------------------------------------------------------------
    // Histogram helpers
    // -------------------------------------------------------------------------
    task read_status(output int state);
      int unsigned word;
      env.read(ADDR_HIST_STATUS, word);
      sync();
      state = int'(word & 7);
      checks++;
      if (!ref_model.state_at.exists(env.apb.access_cycle)) begin
        tb_log::error("HIST_STATUS read in a cycle the reference did not see");
        return;
      end
      if (word != ref_model.state_at[env.apb.access_cycle])
        tb_log::error($sformatf("HIST_STATUS %0d (%s) in cycle %0d, expected %s, start in cycle %0d, last sample in cycle %0d",
                                word, state_label(state), env.apb.access_cycle,
                                state_label(ref_model.state_at[env.apb.access_cycle]),
                                ref_model.start_cycle, ref_model.last_sample));
    endtask

    task read_data(output int unsigned value, input string what);
      env.read(ADDR_HIST_DATA, value);
      sync();
      checks++;
      if (!ref_model.data_at.exists(env.apb.access_cycle)) begin
        tb_log::error({what, ": HIST_DATA read not seen by the reference"});
        return;
      end
      if (value != ref_model.data_at[env.apb.access_cycle])
        tb_log::error($sformatf("%s: HIST_DATA %0d in cycle %0d, expected %0d", what, value,
                                env.apb.access_cycle, ref_model.data_at[env.apb.access_cycle]));
    endtask

    task check_index(string what);
      sync();
      env.read_check(ADDR_HIST_INDEX, ref_model.hist_index, {what, ": HIST_INDEX"});
      checks++;
    endtask

    // Polls HIST_STATUS, every read checked, until the state is reached
    task wait_hist(int wanted, longint limit, string what);
      int     state;
      longint start = env.cycle;
      do read_status(state); while (state != wanted && env.cycle - start < limit);
      if (state != wanted)
        tb_log::error($sformatf("%s: histogram not in %s after %0d cycles", what,
                                state_label(wanted), limit));
    endtask

    // All bins with one HIST_INDEX write, against the own count and the model
    task read_bins(string what);
      int unsigned     value;
      longint unsigned total        = 0;
      int              clipped_low;
      int              clipped_high;
      int              used         = 0;
      env.write(ADDR_HIST_INDEX, 0);
      for (int b = 0; b < BINS; b++) begin
        read_data(value, $sformatf("%s, bin %0d", what, b));
        total += value;
        if (value) used++;
        if (ref_model.bin_count[b] != longint'(tb_mon_model_bin(b)))
          tb_log::error($sformatf("%s: model bin %0d holds %0d, own count %0d", what, b,
                                  tb_mon_model_bin(b), ref_model.bin_count[b]));
      end
      check_index({what, ", after 256 reads"});
      clipped_low  = int'(ref_model.bin_count[0]);
      clipped_high = int'(ref_model.bin_count[BINS-1]);
      tb_log::figure($sformatf("%s: %0d samples in %0d bins, %0d in bin 0, %0d in bin 255", what,
                               total, used, clipped_low, clipped_high));
      if (total != ref_model.samples_taken)
        tb_log::error($sformatf("%s: bins hold %0d samples, %0d taken", what, total,
                                ref_model.samples_taken));
    endtask

    task collect(int unsigned cfg, int unsigned pos, string what, bit clip = 0);
      longint start;
      longint limit;
      env.write(ADDR_HIST_CFG, cfg);
      env.write(ADDR_HIST_POS, pos);
      command(CMD_HIST_START, start);
      limit = CLEAR_CYCLES + (longint'(1) << ((cfg >> 16) & 'h1f)) + 400;
      wait_hist(S_DONE, limit, what);
      read_bins(what);
      if (clip && (ref_model.bin_count[0] == 0 || ref_model.bin_count[BINS-1] == 0))
        tb_log::error({what, ": no sample clipped into bin 0 and bin 255"});
    endtask

    // -------------------------------------------------------------------------
    // mon_hist
    // -------------------------------------------------------------------------
    task t_hist();
      int unsigned value;
      int          state;
      longint      start;
      int          mlse = 0;

      bring_up(0);
      env.run(200);

      // +MLSE=1 runs every collection with the path select on the MLSE
      void'($value$plusargs("MLSE=%d", mlse));
      if (mlse) begin
        mlse_on();
        env.run(LANE_LATENCY + 10);
      end

      // Register map and reset values, up to the level table window at 0xB00
      for (int addr = 'ha00; addr < 'hb00; addr += 4) begin
        bit named = addr inside {ADDR_MON_CMD, ADDR_HIST_CFG, ADDR_HIST_POS, ADDR_HIST_STATUS,
                                 ADDR_HIST_INDEX, ADDR_HIST_DATA, ADDR_SNR_CFG} ||
            (addr >= ADDR_SNAP && addr <= ADDR_SNR_RESULT &&
             !(addr >= ADDR_RESERVED && addr < ADDR_RESERVED + 4 * RESERVED_WORDS));
        env.read(addr, value);
        checks++;
        if (env.apb.err == named)
          tb_log::error($sformatf("read 0x%03h pslverr %0b, expected %0b", addr, env.apb.err,
                                  !named));
        if (!named) begin
          env.write(addr, tb_rand_u32());
          if (!env.apb.err) tb_log::error($sformatf("write 0x%03h not refused", addr));
        end
      end
      env.read_check(ADDR_HIST_CFG, HIST_CFG_RESET, "HIST_CFG reset value");
      env.read_check(ADDR_HIST_POS, HIST_POS_RESET, "HIST_POS reset value");
      env.read_check(ADDR_SNR_CFG, 8, "SNR_CFG as written");
      check_index("HIST_INDEX after the map reads");

      // HIST_DATA reads 0 in IDLE and still advances HIST_INDEX
      read_status(state);
      env.write(ADDR_HIST_INDEX, 250);
      repeat (10) read_data(value, "HIST_DATA in IDLE");
      check_index("HIST_INDEX after reads in IDLE");

      // Settings of the datasheet's cases
      collect(hist_cfg(-512, 2, 11), hist_pos(0, 255, 1), "reset BASE and SHIFT, all positions");
      collect(hist_cfg(-300, 2, 11), hist_pos(5, 255, 32), "one ADC slice, stride 32");
      collect(hist_cfg(-60, 0, 10), hist_pos(10, 20, 3), "window 10 to 20, clipping", 1);
      collect(hist_cfg(100, 1, 9), hist_pos(255, 255, 7), "FIRST and LAST above the width");
      collect(hist_cfg(-512, 7, 9), hist_pos(LANES - 9, 3, 4), "wide bins, LAST below FIRST");
      collect(hist_cfg(-128, 3, 4), hist_pos(1, LANES - 2, LANES - 3), "16 samples");

      // Settings written during a run act from the next start only
      env.write(ADDR_HIST_CFG, hist_cfg(-400, 2, 10));
      env.write(ADDR_HIST_POS, hist_pos(0, LANES - 1, 2));
      command(CMD_HIST_START, start);
      wait_hist(S_COLLECT, 300, "settings written in a run");
      env.write(ADDR_HIST_CFG, hist_cfg(0, 0, 4));
      env.write(ADDR_HIST_POS, hist_pos(7, 7, 1));
      repeat (6) read_data(value, "HIST_DATA in COLLECT");
      wait_hist(S_DONE, 2000, "settings written in a run");
      read_bins("settings written in a run");
      command(CMD_HIST_START, start);
      wait_hist(S_DONE, 600, "settings of the next start");
      read_bins("settings of the next start");

      // HIST_START in CLEAR, in COLLECT and in DONE
      env.write(ADDR_HIST_CFG, hist_cfg(-256, 2, 12));
      env.write(ADDR_HIST_POS, hist_pos(0, LANES - 1, 1));
      command(CMD_HIST_START, start);
      env.run(50);
      read_status(state);
      env.write(ADDR_HIST_CFG, hist_cfg(-300, 2, 12));
      command(CMD_HIST_START, start);
      read_status(state);
      wait_hist(S_COLLECT, 300, "start in CLEAR");
      env.run(1000);
      repeat (4) read_data(value, "HIST_DATA in COLLECT");
      env.write(ADDR_HIST_CFG, hist_cfg(-200, 1, 9));
      env.write(ADDR_HIST_POS, hist_pos(2, LANES - 1, 9));
      command(CMD_HIST_START, start);
      read_status(state);
      if (state != S_CLEAR) tb_log::error("HIST_START in COLLECT did not return to CLEAR");
      wait_hist(S_DONE, 1000, "start in COLLECT");
      read_bins("start in COLLECT");
      env.write(ADDR_HIST_CFG, hist_cfg(-100, 0, 8));
      command(CMD_HIST_START, start);
      repeat (3) read_data(value, "HIST_DATA in CLEAR");
      wait_hist(S_DONE, 600, "start in DONE");
      read_bins("start in DONE");

      // HIST_DATA and HIST_STATUS around the end of a collection, every
      // cycle pair from the last sample to DONE
      command(CMD_HIST_START, start);
      env.write(ADDR_HIST_INDEX, 17);
      while (env.cycle < start + CLEAR_CYCLES + 250) env.step();
      repeat (8) read_status(state);
      repeat (4) read_data(value, "HIST_DATA around FLUSH");
      check_index("HIST_INDEX after reads around FLUSH");
      if (ref_model.last_sample < 0 || state != S_DONE)
        tb_log::error("the reads did not reach DONE after the last sample");

      // rst_n returns IDLE and HIST_INDEX 0 and keeps the settings
      env.write(ADDR_HIST_INDEX, 99);
      env.rst_n = 0;
      env.run(4);
      env.rst_n = 1;
      env.run(2);
      read_status(state);
      check_index("HIST_INDEX after rst_n");
      env.read_check(ADDR_HIST_CFG, hist_cfg(-100, 0, 8), "HIST_CFG kept through rst_n");
      env.read_check(ADDR_HIST_POS, hist_pos(2, LANES - 1, 9), "HIST_POS kept through rst_n");
      read_data(value, "HIST_DATA after rst_n");
    endtask

    // -------------------------------------------------------------------------
    // mon_snr
    // -------------------------------------------------------------------------
    task snapshot_check(string what);
      longint cycle;
      command(CMD_SNAPSHOT, cycle);
      check_set(what, words);
    endtask

    // Runs until the reference has finished the given number of windows
    task wait_windows(longint count, longint limit);
      longint start = env.cycle;
      while (ref_model.windows_done < count && env.cycle - start < limit) env.step();
      if (ref_model.windows_done < count)
        tb_log::error($sformatf("only %0d SNR windows after %0d cycles, %0d expected",
                                ref_model.windows_done, limit, count));
    endtask

    task t_snr();
      longint windows;
      int     db;

      bring_up(0, tb_chan_snr_ber1e4(0) - 2.0, 8);
      env.read_check(ADDR_ADAPT_TARGET, scale, "ADAPT_TARGET at the design scale", 'hff_01ff);

      // Windows of 256 samples in slicer mode
      snapshot_check("snapshot before the first window");
      repeat (6) begin
        env.run(tb_rand_range(200, 700));
        snapshot_check("slicer mode, 256 samples");
      end
      windows = ref_model.windows_done;
      if (windows < 6) tb_log::error($sformatf("only %0d SNR windows completed", windows));

      // SNR_CFG written within a window acts from the next window
      env.run(tb_rand_range(20, 200));
      env.write(ADDR_SNR_CFG, 6);
      env.run(300);
      snapshot_check("SNR_CFG 6 written within a window");
      env.run(tb_rand_range(64, 300));
      snapshot_check("windows of 64 samples");
      env.write(ADDR_SNR_CFG, 2);
      env.run(200);
      snapshot_check("SNR_CFG 2, acting as 4");
      env.write(ADDR_SNR_CFG, 0);
      env.run(tb_rand_range(40, 90));
      snapshot_check("SNR_CFG 0, acting as 4");
      env.write(ADDR_SNR_CFG, 10);
      wait_windows(ref_model.windows_done + 2, 4000);
      env.run(RESULT_LAG + 2);
      snapshot_check("windows of 1024 samples");

      // Short windows over a range of SNR, each result against the bound
      for (int i = 0; i < 48; i++) begin
        tb_chan_set_snr(tb_chan_snr_ber1e4(0) - 6.0 + 0.5 * i);
        env.write(ADDR_SNR_CFG, tb_rand_range(4, 7));
        env.run(tb_rand_range(150, 300));
        snapshot_check($sformatf("short windows at %.1f dB channel SNR",
                                 tb_chan_snr_ber1e4(0) - 6.0 + 0.5 * i));
      end
      tb_chan_set_snr(tb_chan_snr_ber1e4(0) - 2.0);
      tb_log::figure($sformatf("SNR_RESULT.DB against 10 log10(S/E): largest difference %.4f dB over %0d results",
                               db_worst, db_checked));

      // MLSE mode with alpha, where the target follows L and alpha of the cycle
      env.write(ADDR_ADAPT_INIT_MON, scale | 40 << 16);
      mlse_on(40);
      env.write(ADDR_SNR_CFG, 9);
      wait_windows(ref_model.windows_done + 3, 4000);
      env.read_check(ADDR_ADAPT_TARGET, scale | 40 << 16, "ADAPT_TARGET in MLSE mode", 'hff_01ff);
      env.run(RESULT_LAG + 2);
      snapshot_check("MLSE mode, alpha 40");
      mlse_off();

      // Snapshots in the cycle of a result edge and in the cycle after it
      env.write(ADDR_SNR_CFG, 8);
      wait_windows(ref_model.windows_done + 2, 2000);
      begin
        longint due;
        while (ref_model.pending.size() == 0) env.step();
        due = ref_model.pending[0].due;
        write_at(due, ADDR_MON_CMD, CMD_SNAPSHOT);
        check_set("snapshot at the edge taking a result", words);
        while (ref_model.pending.size() == 0) env.step();
        due = ref_model.pending[0].due;
        write_at(due + 1, ADDR_MON_CMD, CMD_SNAPSHOT);
        check_set("snapshot in the cycle after a result", words);
      end

      // Low SNR, where the rounding of t matters least
      tb_chan_set_snr(tb_chan_snr_ber1e4(0) - 8.0);
      env.run(LANE_LATENCY);
      wait_windows(ref_model.windows_done + 3, 2000);
      env.run(RESULT_LAG + 2);
      snapshot_check("low SNR");

      // L of 0 gives S of 0
      env.write(ADDR_ADAPT_INIT_MON, 0);
      reset_lane();
      env.write(ADDR_SNR_CFG, 5);
      wait_windows(ref_model.windows_done + 2, 2000);
      env.run(RESULT_LAG + 2);
      snapshot_check("L of 0");

      // Noiseless channel with the identity set and L at the slicer scale,
      // where every error is 0
      if (tb_chan_open(3, seed, LANES) != 0) tb_log::error("noiseless channel did not open");
      env.write(ADDR_ADAPT_INIT_MON, 128);
      reset_lane();
      for (int k = 0; k < TAPS; k++) env.write(tb_regs::SHADOW_COEF + 4 * k, k == 0 ? 'h100 : 0);
      env.write(tb_regs::SHADOW_CURSOR, 0);
      env.write(tb_regs::COEF_CMD, COMMIT);
      env.write(tb_regs::SLICER_CFG, tb_regs::field("SLICER_CFG.SCALE", 128) |
                                     tb_regs::field("SLICER_CFG.MARGIN", 16));
      env.write(tb_regs::UPDATE, APPLY);
      env.run(LANE_LATENCY + 20);
      wait_windows(ref_model.windows_done + 3, 3000);
      env.run(RESULT_LAG + 2);
      snapshot_check("noiseless channel");
      db = $signed(words[W_RESULT][15:0]);
      tb_log::figure($sformatf("noiseless channel: S %0d, E %0d, DB %0d", ref_model.snap.signal,
                               ref_model.snap.error, db));

      // rst_n within the lag of a result drops that window
      while (ref_model.pending.size() == 0) env.step();
      env.rst_n = 0;
      env.run(3);
      env.rst_n = 1;
      env.run(40);
      snapshot_check("rst_n within the result lag");
      if (ref_model.snap.windows != 0) tb_log::error("window before rst_n was not dropped");
      tb_log::figure($sformatf("mon_snr: %0d windows completed in all", ref_model.windows_done));
    endtask

    // rst_n alone, with a lane latency to refill
    task reset_lane();
      env.rst_n = 0;
      env.run(4);
      env.rst_n = 1;
      env.run(LANE_LATENCY + 4);
    endtask

    // -------------------------------------------------------------------------
    // mon_counters
    // -------------------------------------------------------------------------
    task read_relocks(output int unsigned count);
      env.read(ADDR_SEQ_RELOCKS, count);
    endtask

    task wait_los(bit value, int limit, string what);
      int unsigned status;
      int          count  = 0;
      do begin
        env.read(tb_regs::STATUS, status);
        count++;
      end while (((status & ST_LOS) != 0) != value && count < limit);
      if (((status & ST_LOS) != 0) != value) tb_log::error({what, " not seen in STATUS"});
    endtask

    task los_event(int hold = 100);
      tb_chan_set_los(1);
      wait_los(1, 200, "LOS assert");
      env.run(hold);
      tb_chan_set_los(0);
      wait_los(0, 200, "LOS release");
    endtask

    task t_counters();
      longint      cycle;
      int unsigned words[SET_WORDS];
      int unsigned merges_before;
      int unsigned merges_after;
      int unsigned relocks_before;
      int unsigned relocks_after;
      int          los_count;

      bring_up(0, tb_chan_snr_ber1e4(0) - 1.0);
      env.run(100);

      // Slicer mode
      command(CMD_CLEAR, cycle);
      env.run(tb_rand_range(800, 1200));
      command(CMD_SNAPSHOT, cycle);
      check_set("slicer mode", words);
      if (words[C_LOW_REL] == 0) tb_log::error("no symbol with reliability 0 in slicer mode");
      if (words[C_MLSE_VECTORS] != 0) tb_log::error("MLSE vectors counted in slicer mode");

      // MLSE mode, from a quiet start to a quiet end. A table with a post
      // cursor the equalizer does not produce leaves some blocks unmerged.
      env.read(tb_regs::MLSE_MERGES, merges_before);
      command(CMD_SNAPSHOT | CMD_CLEAR, cycle);
      check_set("snapshot with clear before MLSE mode", words);
      mlse_on(160);
      repeat (3) begin
        env.run(tb_rand_range(400, 800));
        command(CMD_SNAPSHOT, cycle);
        check_set("MLSE mode", words);
      end
      mlse_off();
      env.run(LANE_LATENCY + 10);
      env.read(tb_regs::MLSE_MERGES, merges_after);
      command(CMD_SNAPSHOT, cycle);
      check_set("after MLSE mode", words);
      expect_value("MON_MERGES against the MLSE_MERGES difference", words[C_MERGES],
                   merges_after - merges_before);
      tb_log::figure($sformatf("MLSE mode: %0d vectors compared, %0d disagreements, %0d merges",
                               words[C_MLSE_VECTORS], words[C_DISAGREE], words[C_MERGES]));
      if (words[C_MLSE_VECTORS] < 1000) tb_log::error("too few MLSE vectors compared");
      if (words[C_DISAGREE] == 0) tb_log::error("no disagreement between slicer and MLSE");
      if (words[C_MERGES] == 0) tb_log::error("no merge event in the MLSE run");

      // LOS events with the sequencer disabled
      command(CMD_CLEAR, cycle);
      los_count = ref_model.los_events.size();
      repeat (3) begin
        los_event(tb_rand_range(50, 150));
        env.run(tb_rand_range(50, 200));
        command(CMD_SNAPSHOT, cycle);
        check_set("LOS events", words);
      end
      los_count = ref_model.los_events.size() - los_count;
      expect_value("MON_LOS_EVENTS against three signal losses", words[C_LOS_EVENTS], 3);
      if (los_count != 3)
        tb_log::error($sformatf("%0d LOS events in the model for three signal losses", los_count));

      // The sequencer waits for signal while the channel is off, so only the
      // commands relock
      read_relocks(relocks_before);
      tb_chan_set_los(1);
      wait_los(1, 200, "LOS assert for the relocks");
      command(CMD_SNAPSHOT | CMD_CLEAR, cycle);
      check_set("before the relocks", words);
      env.write(ADDR_SEQ_CTRL_MON, seq_ctrl(1, 0));
      env.run(20);
      for (int i = 0; i < 5; i++) begin
        env.write(ADDR_SEQ_CMD_MON, 1);
        env.run(tb_rand_range(2, 40));
        if (i % 2) begin
          command(CMD_SNAPSHOT, cycle);
          check_set("relocks", words);
        end
      end
      env.run(10);
      read_relocks(relocks_after);
      command(CMD_SNAPSHOT, cycle);
      check_set("after the relocks", words);
      expect_value("MON_RELOCKS against the SEQ_RELOCKS difference", words[C_RELOCKS],
                   relocks_after - relocks_before);
      expect_value("MON_RELOCKS against five commands", words[C_RELOCKS], 5);
      env.write(ADDR_SEQ_CTRL_MON, seq_ctrl(0, 0));
      tb_chan_set_los(0);
      wait_los(0, 200, "LOS release after the relocks");

      // Every counter once more
      env.run(300);
      command(CMD_SNAPSHOT, cycle);
      check_set("end of the test", words);

      // Reserved words between the counters
      for (int addr = ADDR_RESERVED; addr < ADDR_RESERVED + 4 * RESERVED_WORDS; addr += 4) begin
        int unsigned value;
        env.read(addr, value);
        checks++;
        if (!env.apb.err || value != 0)
          tb_log::error($sformatf("reserved 0x%03h read pslverr %0b data 0x%08h, expected 1 and 0",
                                  addr, env.apb.err, value));
        env.write(addr, 32'hffff_ffff);
        checks++;
        if (!env.apb.err) tb_log::error($sformatf("write of reserved 0x%03h not refused", addr));
      end
    endtask

    // -------------------------------------------------------------------------
    // mon_snapshot
    // -------------------------------------------------------------------------
    // Reads the set again and again under traffic, and no word may change
    task hold_check(string what, int rounds);
      int unsigned first[SET_WORDS];
      int unsigned again[SET_WORDS];
      check_set(what, first);
      repeat (rounds) begin
        env.run(tb_rand_range(0, 60));
        read_set(again);
        foreach (again[i]) begin
          checks++;
          if (again[i] != first[i])
            tb_log::error($sformatf("%s: word 0x%03h changed from 0x%08h to 0x%08h without a snapshot",
                                    what, set_address(i), first[i], again[i]));
        end
      end
    endtask

    // A SNAPSHOT with CLEAR at the planned cycle, then a later snapshot of
    // the new interval
    task meet(longint access, string what, output longint unsigned count_before,
              output longint unsigned count_after, input int index);
      int unsigned words[SET_WORDS];
      longint      cycle;
      write_at(access, ADDR_MON_CMD, CMD_SNAPSHOT | CMD_CLEAR);
      check_set({what, ", snapshot with clear"}, words);
      count_before = words[index];
      env.run(30);
      command(CMD_SNAPSHOT, cycle);
      check_set({what, ", next snapshot"}, words);
      count_after = words[index];
    endtask

    task t_snapshot();
      longint          cycle;
      longint          event_edge;
      longint          anchor;
      longint          delay;
      longint unsigned count_before;
      longint unsigned count_after;
      longint unsigned lost;
      int unsigned     words[SET_WORDS];
      int              met;

      bring_up(0, tb_chan_snr_ber1e4(0) - 1.0, 6);
      env.run(100);
      mlse_on();

      // Consistent sets under traffic
      for (int i = 0; i < 6; i++) begin
        env.run(tb_rand_range(100, 400));
        command(CMD_SNAPSHOT, cycle);
        hold_check($sformatf("snapshot %0d", i), 4);
      end

      // SNAPSHOT with CLEAR, where the two intervals miss one edge only
      for (int i = 0; i < 4; i++) begin
        env.run(tb_rand_range(50, 300));
        command(CMD_SNAPSHOT | CMD_CLEAR, cycle);
        hold_check($sformatf("snapshot with clear %0d", i), 2);
        env.run(tb_rand_range(100, 300));
        command(CMD_SNAPSHOT, cycle);
        hold_check($sformatf("snapshot after clear %0d", i), 2);
      end
      for (int i = 0; i < COUNTERS; i++) begin
        if (ref_model.lost[i] != 0)
          tb_log::info($sformatf("%0d increments of %s lost to clears so far", ref_model.lost[i],
                                 counter_name(i)));
      end
      mlse_off();

      // A clear meeting a LOS event. The delay from the loss of the signal
      // to the event is measured once, then the clear is placed one cycle
      // early, on the edge of the event and one cycle late.
      anchor = env.cycle + 8 - ((env.cycle - release_cycle) % 8) + 64;
      met = 0;
      for (int trial = 0; trial < 4; trial++) begin
        int events = ref_model.los_events.size();
        command(CMD_CLEAR, cycle);
        while (env.cycle < anchor) env.step();
        tb_chan_set_los(1);
        if (trial == 0) begin
          wait_los(1, 200, "LOS assert");
          if (ref_model.los_events.size() == events) begin
            tb_log::error("no LOS event seen by the reference");
            return;
          end
          delay = ref_model.los_events[$] - anchor;
          tb_log::info($sformatf("LOS event %0d cycles after the signal was removed", delay));
        end else begin
          longint planned = anchor + delay + EVENT_LAG + (trial - 2);
          lost = ref_model.lost[C_LOS_EVENTS];
          meet(planned, $sformatf("clear %0d cycles from the LOS event edge", trial - 2),
               count_before, count_after, C_LOS_EVENTS);
          if (ref_model.los_events.size() != events + 1 ||
              ref_model.los_events[$] != anchor + delay) begin
            tb_log::error("LOS event moved between trials");
          end else if (trial == 2) begin
            met++;
            expect_value("LOS event lost to the clear on its edge", count_before + count_after, 0);
            expect_value("LOS increment lost in the reference", ref_model.lost[C_LOS_EVENTS] - lost,
                         1);
          end else begin
            expect_value("LOS event kept by a clear off its edge", count_before + count_after, 1);
          end
        end
        env.run(100);
        tb_chan_set_los(0);
        wait_los(0, 200, "LOS release");
        anchor = env.cycle + 8 - ((env.cycle - release_cycle) % 8) + 256;
      end
      if (met == 0) tb_log::error("no clear could be placed on a LOS event");

      // A clear meeting a relock. The sequencer waits for signal, and the
      // clear follows the SEQ_CMD write by two, three and four cycles.
      tb_chan_set_los(1);
      wait_los(1, 200, "LOS assert for the relocks");
      env.write(ADDR_SEQ_CTRL_MON, seq_ctrl(1, 0));
      env.run(20);
      met = 0;
      for (int gap = 2; gap <= 4; gap++) begin
        int inputs = ref_model.relock_inputs.size();
        lost = ref_model.lost[C_RELOCKS];
        command(CMD_CLEAR, cycle);
        env.write(ADDR_SEQ_CMD_MON, 1);
        cycle = env.apb.access_cycle;
        meet(cycle + gap, $sformatf("clear %0d cycles after SEQ_CMD.RELOCK", gap), count_before,
             count_after, C_RELOCKS);
        if (ref_model.relock_inputs.size() != inputs + 1) begin
          tb_log::error("the relock command gave no relock in the model");
          continue;
        end
        event_edge = ref_model.relock_inputs[$] + EVENT_LAG;
        tb_log::info($sformatf("SEQ_CMD in cycle %0d, relock input in cycle %0d, clear in cycle %0d",
                               cycle, ref_model.relock_inputs[$], cycle + gap));
        if (event_edge == cycle + gap) begin
          met++;
          expect_value("relock lost to the clear on its edge", count_before + count_after, 0);
        end else begin
          expect_value("relock kept by a clear off its edge", count_before + count_after, 1);
        end
        env.run(20);
      end
      if (met == 0) tb_log::error("no clear could be placed on a relock");
      env.write(ADDR_SEQ_CTRL_MON, seq_ctrl(0, 0));
      tb_chan_set_los(0);
      wait_los(0, 200, "LOS release");

      // rst_n clears the readable set
      env.run(200);
      command(CMD_SNAPSHOT, cycle);
      hold_check("before rst_n", 1);
      env.rst_n = 0;
      env.run(3);
      env.rst_n = 1;
      env.run(20);
      hold_check("after rst_n", 2);
      foreach (ref_model.snap.count[i])
        if (ref_model.snap.count[i] != 0) tb_log::error("reference set not cleared by rst_n");
      env.run(100);
      command(CMD_SNAPSHOT, cycle);
      hold_check("after rst_n and a snapshot", 1);
    endtask

    // -------------------------------------------------------------------------
    // mon_saturation
    // -------------------------------------------------------------------------
    // Writes a live counter of the design and of the model at the same
    // falling edge
    task deposit(int index, int unsigned value);
      deposit_index   = index;
      deposit_value   = value;
      deposit_request = 1;
      repeat (4) if (deposit_request || deposit_done) env.step();
      if (deposit_request || deposit_done) begin
        tb_log::error($sformatf("deposit into MON_%s not served", counter_name(index)));
        deposit_request = 0;
        deposit_done    = 0;
      end
    endtask

    task t_saturation();
      longint      cycle;
      int unsigned words[SET_WORDS];
      int unsigned margin[COUNTERS];

      bring_up(0, tb_chan_snr_ber1e4(0) - 1.0);
      env.run(100);
      mlse_on();
      env.run(200);

      // Every counter a little below the top, the rate of each counter taken
      // from one interval first
      command(CMD_SNAPSHOT | CMD_CLEAR, cycle);
      env.run(200);
      command(CMD_SNAPSHOT, cycle);
      check_set("rates", words);
      for (int i = 0; i < COUNTERS; i++) begin
        margin[i] = words[i] / 4;
        deposit(i, 32'hffff_ffff - margin[i]);
      end
      command(CMD_SNAPSHOT, cycle);
      check_set("just after the deposits", words);
      env.run(400);
      command(CMD_SNAPSHOT, cycle);
      check_set("after saturation", words);
      foreach (margin[i])
        if (words[i] != 32'hffff_ffff && margin[i] != 0)
          tb_log::error($sformatf("MON_%s at %0d, not saturated", counter_name(i), words[i]));

      // Events on saturated counters. The lane checker flags a counter that
      // leaves its limit without a clear, so a clear comes before the
      // deposits below the limit.
      command(CMD_CLEAR, cycle);
      los_event();
      env.write(ADDR_SEQ_CTRL_MON, seq_ctrl(1, 0));
      deposit(C_LOS_EVENTS, 32'hffff_ffff);
      tb_chan_set_los(1);
      wait_los(1, 200, "LOS assert");
      deposit(C_RELOCKS, 32'hffff_fffe);
      repeat (3) begin
        env.write(ADDR_SEQ_CMD_MON, 1);
        env.run(10);
      end
      command(CMD_SNAPSHOT, cycle);
      check_set("relocks and LOS at the top", words);
      expect_value("MON_RELOCKS saturated", words[C_RELOCKS], 32'hffff_ffff);
      expect_value("MON_LOS_EVENTS saturated", words[C_LOS_EVENTS], 32'hffff_ffff);
      env.write(ADDR_SEQ_CTRL_MON, seq_ctrl(0, 0));
      tb_chan_set_los(0);
      wait_los(0, 200, "LOS release");

      // Saturated counters clear and count again
      env.run(100);
      command(CMD_SNAPSHOT | CMD_CLEAR, cycle);
      check_set("snapshot with clear at the top", words);
      env.run(300);
      command(CMD_SNAPSHOT, cycle);
      check_set("after the clear", words);
      if (words[C_VECTORS] == 0 || words[C_VECTORS] > 400)
        tb_log::error("MON_VECTORS did not count again from 0");

      // Saturated counters and rst_n
      for (int i = 0; i < COUNTERS; i++) deposit(i, 32'hffff_ffff);
      env.run(20);
      command(CMD_SNAPSHOT, cycle);
      check_set("all counters at the top", words);
      env.rst_n = 0;
      env.run(3);
      env.rst_n = 1;
      env.run(LANE_LATENCY + 100);
      command(CMD_SNAPSHOT, cycle);
      check_set("after rst_n", words);
    endtask
  endclass

endpackage

`ifndef DM_NETLIST
// =============================================================================
// Deposit into the live counters of the lane's monitor
// =============================================================================
// The write lands at the falling edge, after the counters took their last
// edge, so the design and the model both start the cycle from the value.
module tb_mon_deposit;

  import tb_mon_pkg::*;

  always @(negedge tb_lane.clk) begin
    if (deposit_request) begin
      tb_lane.dut.u_monitor.u_counters.live_q[deposit_index] = deposit_value;
      tb_mon_model_deposit(deposit_index, deposit_value);
      deposit_request = 0;
      deposit_done    = 1;
    end
  end

endmodule

bind tb_lane tb_mon_deposit u_mon_deposit ();
`endif
