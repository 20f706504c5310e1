// =============================================================================
// tb_loopback_pkg.sv : transmit agent and loopback tests
// =============================================================================

`timescale 1ns / 10ps

package tb_loopback_pkg;

  import dm_pkg::*;
  import tb_lane_pkg::*;
  import tb_ber_pkg::*;

  typedef virtual tb_tx_if #(.LANES(LANES)) tx_vif_t;

  // ---------------------------------------------------------------------------
  // DPI: transmit model, DAC and channel hook
  // ---------------------------------------------------------------------------
  import "DPI-C" function chandle dm_tx_dpi_new(input int lanes);
  import "DPI-C" function void dm_tx_dpi_cycle(input chandle h, input int rst_n, input int presetn,
                                               input int tvalid, input bit [447:0] tdata,
                                               input int psel, input int penable, input int pwrite,
                                               input int paddr, input int pwdata, input int pstrb,
                                               output int tready, output bit [1791:0] dac,
                                               output int prdata, output int pready,
                                               output int pslverr, output int irq);
  import "DPI-C" function int tb_lb_dac_open(input int nonlinear);
  import "DPI-C" function int tb_lb_dac_fit(input int index);
  import "DPI-C" function int tb_lb_chan_external(input int predist, input int lead);
  import "DPI-C" function int tb_lb_tx_filter(input int cursor, input int taps[8]);
  import "DPI-C" function real tb_lb_level(input int index);
  import "DPI-C" function real tb_lb_snr();
  import "DPI-C" function longint tb_lb_starved();
  import "DPI-C" function void tb_lb_push(input chandle tx, input bit [8*LANES-1:0] dac);

  // ---------------------------------------------------------------------------
  // Transmit registers
  // ---------------------------------------------------------------------------
  localparam int TX_CTRL       = 'h004;
  localparam int TX_ENC_CTRL   = 'h008;
  localparam int TX_UPDATE     = 'h00C;
  localparam int TX_PRBS_SEED  = 'h030;
  localparam int TX_COMMIT     = 'h040;
  localparam int TX_FFE_CURSOR = 'h048;
  localparam int TX_FFE_ACTIVE = 'h04C;
  localparam int TX_FFE_SHADOW = 'h080;
  localparam int TX_FFE_TAPS   = 'h0A0;
  localparam int TX_PD_SHADOW  = 'h100;
  localparam int TX_PD_ACTIVE  = 'h180;

  localparam int MODEL_UNITS   = 'h60;  // calibration and monitor registers mapped
  localparam int LEAD_VECTORS  = 4;
  localparam int TX_TAPS       = 8;

  // ---------------------------------------------------------------------------
  // Test inputs
  // ---------------------------------------------------------------------------
  typedef struct {
    int cursor;
    int tap[TX_TAPS];
  } tx_ffe_set_t;

  // One set per line: index, cursor and the eight taps
  function automatic bit read_ffe_sets(string file_name, output tx_ffe_set_t sets[2]);
    int    file;
    string line;
    int    index;
    int    count = 0;
    tx_ffe_set_t set;

    file = $fopen(file_name, "r");
    if (file == 0) begin
      tb_log::error($sformatf("cannot open %s", file_name));
      return 0;
    end
    while ($fgets(line, file)) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%d %d %d %d %d %d %d %d %d %d", index, set.cursor, set.tap[0], set.tap[1],
                  set.tap[2], set.tap[3], set.tap[4], set.tap[5], set.tap[6], set.tap[7]) != 10) begin
        tb_log::error($sformatf("%s: cannot parse '%s'", file_name, line));
        continue;
      end
      if (index < 0 || index > 1 || set.cursor < 0 || set.cursor >= TX_TAPS) begin
        tb_log::error($sformatf("%s: set %0d with cursor %0d out of range", file_name, index,
                                set.cursor));
        continue;
      end
      foreach (set.tap[k])
        if (set.tap[k] < -256 || set.tap[k] > 255)
          tb_log::error($sformatf("%s: tap %0d of set %0d out of the 9-bit range", file_name, k,
                                  index));
      sets[index] = set;
      count++;
    end
    $fclose(file);
    if (count != 2) tb_log::error($sformatf("%s holds %0d sets, 2 expected", file_name, count));
    return count == 2;
  endfunction

  // Model BER column of the profile's SNR point
  function automatic real read_model_ber(string file_name, int profile);
    int    file;
    string line;
    int    number;
    string name;
    real   snr, alpha, ber;
    real   found = -1.0;

    file = $fopen(file_name, "r");
    if (file == 0) begin
      tb_log::error($sformatf("cannot open %s", file_name));
      return -1.0;
    end
    while (found < 0.0 && $fgets(line, file)) begin
      if (line.len() == 0 || line.substr(0, 0) == "#") continue;
      if ($sscanf(line, "%d %s %f %f %f", number, name, snr, alpha, ber) != 5) continue;
      if (number == profile) found = ber;
    end
    $fclose(file);
    if (!(found > 0.0))
      tb_log::error($sformatf("no model BER for profile %0d in %s", profile, file_name));
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Transmit agent
  // ---------------------------------------------------------------------------
  // Inputs change a quarter cycle after the rising edge and outputs are read
  // half a cycle after it, so the DAC vector reaches the channel before the
  // receive side steps it at the falling edge.
  class tb_tx_agent;
    typedef enum {
      APB_IDLE,
      APB_SETUP,
      APB_ACCESS
    } phase_e;

    tx_vif_t      vif;
    chandle       model;
    bit           rst_n;
    bit           presetn;
    longint       cycle;
    longint       compared;
    longint       mismatches;

    phase_e       phase;
    bit           write;
    int unsigned  addr;
    int unsigned  wdata;
    bit           done;
    bit           err;
    int unsigned  rdata;

    function new(tx_vif_t vif);
      this.vif = vif;
      model    = dm_tx_dpi_new(LANES);
      phase    = APB_IDLE;
      drive();
    endfunction

    function void start(bit write, int unsigned addr, int unsigned wdata);
      this.write = write;
      this.addr  = addr;
      this.wdata = wdata;
      phase      = APB_SETUP;
      done       = 0;
    endfunction

    function void drive();
      vif.rst_n   = rst_n;
      vif.presetn = presetn;
      vif.tvalid  = 1'b0;
      vif.tdata   = '0;
      vif.psel    = phase != APB_IDLE;
      vif.penable = phase == APB_ACCESS;
      vif.pwrite  = phase != APB_IDLE && write;
      vif.paddr   = phase != APB_IDLE ? 12'(addr) : '0;
      vif.pwdata  = phase != APB_IDLE ? wdata : '0;
      vif.pstrb   = 4'hf;
      vif.pprot   = '0;
    endfunction

    function void fail(string what);
      mismatches++;
      tb_log::error($sformatf("transmit lane: %s", what));
    endfunction

    // Model cycle, comparison and the push into the channel
    function void evaluate();
      bit [447:0]  tdata = '0;
      bit [1791:0] dac;
      int          tready, prdata, pready, pslverr, irq;
      bit          access = phase == APB_ACCESS;

      dm_tx_dpi_cycle(model, rst_n, presetn, 0, tdata, int'(vif.psel), int'(vif.penable),
                      int'(vif.pwrite), int'(vif.paddr), int'(vif.pwdata), int'(vif.pstrb), tready,
                      dac, prdata, pready, pslverr, irq);

      // The flip-flops hold their random start until the first edge
      if (cycle >= 2) begin
        compared++;
        if (vif.dac_code !== dac[8*LANES-1:0])
          fail($sformatf("dac_code differs from the model in cycle %0d", cycle));
        if (vif.tready !== 1'(tready)) fail($sformatf("s_axis_tready %b, model %0d", vif.tready, tready));
        if (vif.irq !== 1'(irq)) fail($sformatf("irq %b, model %0d", vif.irq, irq));
        if (vif.pready !== 1'(pready)) fail($sformatf("pready %b, model %0d", vif.pready, pready));
        if (access && vif.pslverr !== 1'(pslverr))
          fail($sformatf("pslverr %b at 0x%03h, model %0d", vif.pslverr, addr, pslverr));
        if (access && !write && vif.prdata !== prdata)
          fail($sformatf("prdata 0x%08h at 0x%03h, model 0x%08h", vif.prdata, addr, prdata));
      end

      if (access && vif.pready) begin
        done  = 1;
        err   = vif.pslverr;
        rdata = vif.prdata;
        phase = APB_IDLE;
      end else if (phase == APB_SETUP) phase = APB_ACCESS;

      tb_lb_push(model, vif.dac_code);
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        #0.25;
        drive();
        #0.25;
        evaluate();
        cycle++;
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Loopback run
  // ---------------------------------------------------------------------------
  // The receive lane is brought up as in the BER tests, with the host-loaded
  // design of the profile, and then decides on the MLSE path. The PRBS31
  // checker of the receive lane gives the bit errors end to end.
  class tb_loopback_test extends tb_ber_test;
    tb_tx_agent  tx;

    // Settings
    bit          precode;
    bit          nonlinear = 1;
    bit          predist   = 1;
    bit          at_point;
    longint      vectors   = 20000;
    int unsigned tx_seed   = 'h1234_5678;
    bit          program_ffe;
    tx_ffe_set_t ffe_sets[2];
    bit          measure_lock;

    // Results
    longint      prbs_errors;
    longint      prbs_beats;
    bit          prbs_locked;
    real         ber;
    longint      lock_cycle = -1;
    longint      enable_cycle;

    function new(tb_env env, tb_tx_agent tx);
      super.new(env);
      this.tx = tx;
    endfunction

    task tx_access(bit write, int addr, int unsigned data, output int unsigned rdata);
      while (tx.phase != tb_tx_agent::APB_IDLE) env.step();
      tx.start(write, addr, data);
      while (!tx.done) env.step();
      rdata = tx.rdata;
      if (tx.err) tb_log::error($sformatf("transmit lane refused access to 0x%03h", addr));
    endtask

    task tx_write(int addr, int unsigned data);
      int unsigned ignored;
      tx_access(1, addr, data, ignored);
    endtask

    // Shadow set, commit and the active readback once the copy is made
    task tx_load_ffe(tx_ffe_set_t set);
      int unsigned value;

      tx_write(TX_FFE_CURSOR, set.cursor);
      for (int k = 0; k < TX_TAPS; k++) tx_write(TX_FFE_SHADOW + 4 * k, set.tap[k] & 'h1ff);
      tx_write(TX_COMMIT, 1);
      env.run(8);

      tx_access(0, TX_FFE_ACTIVE, 0, value);
      if (int'(value) != set.cursor)
        tb_log::error($sformatf("active FFE cursor reads %0d, written %0d", value, set.cursor));
      for (int k = 0; k < TX_TAPS; k++) begin
        tx_access(0, TX_FFE_TAPS + 4 * k, 0, value);
        if (int'(value) != set.tap[k])
          tb_log::error($sformatf("active FFE tap %0d reads %0d, written %0d", k, int'(value),
                                  set.tap[k]));
      end
    endtask

    // Cycles from the receive lane enable to STATUS.PRBS_LOCK
    task wait_prbs_lock(longint enable_cycle, longint limit);
      int unsigned value;
      do begin
        env.read(tb_regs::STATUS, value);
        if (value & tb_regs::field("STATUS.PRBS_LOCK")) begin
          lock_cycle = env.apb.access_cycle - enable_cycle;
          return;
        end
      end while (env.cycle - enable_cycle < limit);
      tb_log::error($sformatf("PRBS31 checker not locked %0d cycles after the lane enable", limit));
    endtask

    // -------------------------------------------------------------------------
    // Bring-up of both lanes
    // -------------------------------------------------------------------------
    virtual task bring_up(int unsigned seed);
      int          coef[TAPS];
      int unsigned entry;
      int unsigned dp_ctrl = THR_DERIVED | (precode ? tb_regs::field("DP_CTRL.PRECODE_EN") : 0);

      if (tb_chan_open(profile, seed, LANES) != 0)
        tb_log::error($sformatf("channel profile %0d did not open", profile));
      void'(tb_lb_dac_open(nonlinear));
      if (tb_lb_chan_external(predist, LEAD_VECTORS) != 0)
        tb_log::error("channel did not take the transmit lane as its source");
      if (at_point) tb_chan_set_snr(snr_db);
      if (program_ffe && tb_lb_tx_filter(ffe_sets[0].cursor, ffe_sets[0].tap) != 0)
        tb_log::error("channel design did not take the transmit FFE set");
      snr_db     = tb_lb_snr();
      tx.rst_n   = 0;
      tx.presetn = 0;
      env.reset_both();
      tx.rst_n   = 1;
      tx.presetn = 1;

      // Transmit lane: fitted table, PRBS31, precoding
      if (predist) begin
        for (int i = 0; i < 17; i++) tx_write(TX_PD_SHADOW + 4 * i, tb_lb_dac_fit(i) & 'h1ff);
        tx_write(TX_COMMIT, 2);
        env.run(12);
        for (int i = 0; i < 17; i++) begin
          tx_access(0, TX_PD_ACTIVE + 4 * i, 0, entry);
          if (int'(entry) != tb_lb_dac_fit(i))
            tb_log::error($sformatf("active breakpoint %0d reads %0d, written %0d", i, int'(entry),
                                    tb_lb_dac_fit(i)));
        end
      end
      if (program_ffe) tx_load_ffe(ffe_sets[0]);
      tx_write(TX_PRBS_SEED, tx_seed & 'h7fff_ffff);
      tx_write(TX_ENC_CTRL, 1 | (precode << 4));
      tx_write(TX_UPDATE, 1);
      tx_write(TX_CTRL, 1);

      // Receive lane on the slicer path
      if (tb_chan_design(cursor) != 0) tb_log::error("channel FFE design failed");
      for (int k = 0; k < TAPS; k++) coef[k] = tb_chan_design_coef(k);
      scale = tb_chan_design_scale();
      for (int k = 0; k < TAPS; k++)
        env.write(SHADOW_COEF + WORD_BYTES * k, coef[k] & COEF_MASK);
      env.write(SHADOW_CURSOR, tb_regs::field("CURSOR.CURSOR", cursor));
      env.write(COEF_CMD, tb_regs::field("COEF_CMD.COMMIT"));
      env.write(SLICER_CFG, tb_regs::field("SLICER_CFG.SCALE", scale) |
                tb_regs::field("SLICER_CFG.MARGIN", slicer_margin));
      env.write(DP_CTRL, dp_ctrl);
      env.write(UPDATE, APPLY);
      env.write(CTRL, tb_regs::field("CTRL.LANE_EN") | tb_regs::field("CTRL.OUT_EN") |
                tb_regs::field("CTRL.PRBS_EN") | tb_regs::field("CTRL.HOST_LOCK"));
      enable_cycle = env.apb.access_cycle;

      env.sb.check_data = 1;
      for (int i = 0; i < 4 * LANE_LATENCY && !env.sb.data_aligned; i++) env.step();
      if (!env.sb.data_aligned) tb_log::error("decoded data never aligned with the transmitter");
      delta       = env.sb.data_delta;
      host_target = 1;
      if (measure_lock) wait_prbs_lock(enable_cycle, 8 * LANE_LATENCY);
    endtask

    // The parent's switch leaves precoding off, so the data path control is
    // written here with the precoding of the run.
    task switch_mlse();
      int unsigned dp_ctrl = THR_DERIVED | PATH_MLSE |
          (precode ? tb_regs::field("DP_CTRL.PRECODE_EN") : 0);
      env.write(MLSE_CFG, tb_regs::field("MLSE_CFG.SHIFT", mlse_shift) |
                tb_regs::field("MLSE_CFG.MARGIN", mlse_margin));
      env.write(UPDATE, APPLY);
      env.write(MLSE_CTRL, tb_regs::field("MLSE_CTRL.ENABLE"));
      env.run(LANE_LATENCY + 1);
      env.write(DP_CTRL, dp_ctrl);
      env.write(UPDATE, APPLY);
    endtask

    // -------------------------------------------------------------------------
    // One run
    // -------------------------------------------------------------------------
    task run_once(int profile);
      int unsigned seed = 1;
      int unsigned value;
      longint      data_errors;
      longint      data_bits;
      longint      first_errors;
      string       dac_name;
      string       precode_name;

      this.profile = profile;
      void'($value$plusargs("SEED=%d", seed));
      void'($value$plusargs("VECTORS=%d", vectors));
      load_registers();
      if (!read_point(profile, snr_db)) return;

      bring_up(seed);
      load_target();
      switch_mlse();
      env.run(2 * LANE_LATENCY);

      // Counters cleared once the MLSE decides
      env.write(tb_regs::PRBS_CTRL, tb_regs::field("PRBS_CTRL.CLEAR"));
      env.sb.restart_data();
      env.sb.check_data = 1;
      if (program_ffe) begin
        env.run(vectors / 2);
        env.read(tb_regs::PRBS_ERRORS, value);
        first_errors = value;
        tx_load_ffe(ffe_sets[1]);
        tb_log::info($sformatf("second transmit FFE set committed and read back, %0d PRBS31 errors before it",
                               first_errors));
        // Reload the receive design for the new set. The first set's design
        // leaves enough residual ISI on the long profile for occasional bit
        // errors at the default SNR.
        if (tb_lb_tx_filter(ffe_sets[1].cursor, ffe_sets[1].tap) != 0)
          tb_log::error("channel design did not take the second transmit FFE set");
        load_target();
        env.run(vectors - vectors / 2);
      end else env.run(vectors);
      env.read(tb_regs::STATUS, value);
      prbs_locked = (value & tb_regs::field("STATUS.PRBS_LOCK")) != 0;
      env.read(tb_regs::PRBS_ERRORS, value);
      prbs_errors = value;
      env.read(tb_regs::PRBS_BEATS, value);
      prbs_beats  = value;
      data_errors = env.sb.data_errors;
      data_bits   = env.sb.data_bits;
      ber         = prbs_beats ? real'(prbs_errors) / real'(2 * LANES * prbs_beats) : 1.0;

      if (!nonlinear) dac_name = "ideal DAC";
      else if (predist) dac_name = "nonlinear DAC with fitted table";
      else dac_name = "nonlinear DAC, identity table";
      precode_name = precode ? "on" : "off";
      tb_log::figure($sformatf("loopback profile %0d %s: %s, precoding %s, SNR %.2f dB, levels %.3f %.3f %.3f %.3f",
                               profile, tb_chan_name(profile), dac_name, precode_name, snr_db,
                               tb_lb_level(0), tb_lb_level(1), tb_lb_level(2), tb_lb_level(3)));
      tb_log::figure($sformatf("loopback profile %0d %s: PRBS31 checker %0d errors in %0d vectors, BER %.3e, lock %0d, scoreboard %0d errors in %0d bits",
                               profile, tb_chan_name(profile), prbs_errors, prbs_beats, ber,
                               prbs_locked, data_errors, data_bits));
      if (measure_lock)
        tb_log::figure($sformatf("loopback profile %0d %s: PRBS31 checker locked %0d cycles after the receive lane enable",
                                 profile, tb_chan_name(profile), lock_cycle));

      // Checks of every run
      if (!prbs_locked) tb_log::error("receive PRBS31 checker not locked at the end");
      if (prbs_beats < vectors - 8)
        tb_log::error($sformatf("only %0d vectors checked, %0d run", prbs_beats, vectors));
      if (data_bits < 2 * LANES * (vectors - 2 * LANE_LATENCY))
        tb_log::error($sformatf("scoreboard compared only %0d bits", data_bits));
      if (tb_lb_starved() != 0)
        tb_log::error($sformatf("channel reached %0d symbols the lane had not sent", tb_lb_starved()));
      if (!at_point && (prbs_errors != 0 || data_errors != 0))
        tb_log::error("bit errors at the profile's default SNR");
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Runner
  // ---------------------------------------------------------------------------
  class tb_loopback_runner;
    lane_vif_t    vif;
    tb_env        env;
    tb_tx_agent   tx;
    string        test;

    function new(lane_vif_t vif, tx_vif_t tx_vif);
      longint limit = 400000;
      this.vif = vif;
      void'($value$plusargs("TIMEOUT=%d", limit));
      env = new(vif, limit);
      tx  = new(tx_vif);
    endfunction

    // Default SNR, error-free
    task t_clean(int profile, bit precode);
      tb_loopback_test run = new(env, tx);
      run.precode = precode;
      run.run_once(profile);
    endtask

    // BER point: the nonlinear DAC with the fitted table, the ideal DAC and
    // the nonlinear DAC with the identity table, on the same noise
    task t_ber(int profile);
      tb_loopback_test fitted = new(env, tx);
      tb_loopback_test ideal  = new(env, tx);
      tb_loopback_test plain  = new(env, tx);
      fitted.at_point = 1;
      fitted.vectors  = 62500;
      fitted.run_once(profile);
      ideal.at_point  = 1;
      ideal.vectors   = fitted.vectors;
      ideal.nonlinear = 0;
      ideal.predist   = 0;
      ideal.run_once(profile);
      plain.at_point  = 1;
      plain.vectors   = fitted.vectors;
      plain.predist   = 0;
      plain.run_once(profile);
      tb_log::figure($sformatf("loopback profile %0d %s at %.2f dB: BER %.3e fitted table, %.3e ideal DAC, %.3e identity table",
                               profile, tb_chan_name(profile), fitted.snr_db, fitted.ber, ideal.ber,
                               plain.ber));
      if (fitted.ber > 1e-3 || ideal.ber > 1e-3 || plain.ber > 1e-3)
        tb_log::error("BER above 1e-3 at the profile's BER point");
    endtask

    // Programmed transmit FFE, a second set committed halfway through
    task t_ffe(int profile);
      tb_loopback_test run = new(env, tx);
      string           file_name = "dv/tests/cases/loopback_tx_ffe.txt";
      void'($value$plusargs("FFE_SETS=%s", file_name));
      if (!read_ffe_sets(file_name, run.ffe_sets)) return;
      run.program_ffe  = 1;
      run.measure_lock = 1;
      run.run_once(profile);
    endtask

    // BER point with precoding at both ends. The limit is the specification's
    // BER target of 1.5 times the model, doubled because every isolated symbol
    // error of the precoded stream decodes as two.
    task t_ber_precode(int profile);
      tb_loopback_test run = new(env, tx);
      real             model_ber;
      real             limit;
      run.at_point     = 1;
      run.precode      = 1;
      run.vectors      = 62500;
      run.measure_lock = 1;
      run.run_once(profile);
      model_ber = read_model_ber(run.points_file, profile);
      if (model_ber <= 0.0) return;
      limit = 2.0 * 1.5 * model_ber;
      tb_log::figure($sformatf("loopback profile %0d %s at %.2f dB, precoding on: BER %.3e, model %.3e without precoding, ratio %.2f, limit %.3e",
                               profile, tb_chan_name(profile), run.snr_db, run.ber, model_ber,
                               run.ber / model_ber, limit));
      if (run.ber > limit)
        tb_log::error($sformatf("BER %.3e above the limit %.3e", run.ber, limit));
    endtask

    task run();
      int unsigned seed = 1;
      if (!$value$plusargs("TEST=%s", test)) test = "";
      void'($value$plusargs("SEED=%d", seed));
      tb_rand_seed(seed);
      tb_regs::load();
      if (tb_bt_open(LANES) != 0) tb_log::error("bit-true model did not open");
      tb_bt_set_options(MODEL_UNITS);
      $display("INFO    test %s, seed %0d, lane width %0d", test, seed, LANES);

      fork
        env.dog.run();
        tx.run();
      join_none

      case (test)
        "loopback_p0":             t_clean(0, 0);
        "loopback_p1":             t_clean(1, 0);
        "loopback_p2":             t_clean(2, 0);
        "loopback_precode_p0":     t_clean(0, 1);
        "loopback_precode_p1":     t_clean(1, 1);
        "loopback_precode_p2":     t_clean(2, 1);
        "loopback_ber_p0":         t_ber(0);
        "loopback_ber_p1":         t_ber(1);
        "loopback_ber_p2":         t_ber(2);
        "loopback_ffe_p1":         t_ffe(1);
        "loopback_ber_precode_p0": t_ber_precode(0);
        "loopback_ber_precode_p1": t_ber_precode(1);
        "loopback_ber_precode_p2": t_ber_precode(2);
        default:                   tb_log::error($sformatf("unknown test '%s'", test));
      endcase
      finish();
    endtask

    task finish();
      if (env.cycle == 0) begin
        $display("TEST FAILED");
        $fatal(1, "test '%s' ran no cycle", test);
      end
      env.run(4);
      $display("SUMMARY receive lane: beats compared %0d, model mismatches %0d",
               env.sb.beats_compared, env.sb.mismatches);
      $display("SUMMARY transmit lane: %0d cycles compared, %0d mismatches", tx.compared,
               tx.mismatches);
      if (tx.compared == 0) tb_log::error("no transmit cycle was compared");
      if (env.sb.vectors_ffe == 0) tb_log::error("no vector was compared at ffe_out");
      if (tb_log::errors == 0) $display("TEST PASSED");
      else begin
        $display("TEST FAILED");
        $fatal(1, "%0d errors", tb_log::errors);
      end
      $finish;
    endtask
  endclass

endpackage
