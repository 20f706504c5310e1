// =============================================================================
// tb_tx_pkg.sv : transmit lane testbench environment
// =============================================================================

`timescale 1ns / 10ps

package tb_tx_pkg;

  import dm_pkg::APB_ADDR_W;
  import dm_pkg::APB_DATA_W;
  import dm_pkg::APB_STRB_W;

  // A reduced width (+define+TB_LANES=32) builds the functional testbench
`ifdef TB_LANES
  localparam int LANES         = `TB_LANES;
`else
  localparam int LANES         = dm_pkg::LANE_WIDTH_DEFAULT;
`endif
  localparam int TDATA_W       = 2 * LANES;
  localparam int DAC_BITS      = 8 * LANES;
  localparam int LATENCY       = 14;

  // The model's ports are sized for the full width at every width
  localparam int MODEL_TDATA_W = 448;
  localparam int MODEL_DAC_W   = 1792;

  typedef virtual tb_tx_if #(.LANES(LANES)) tx_vif_t;

  // ---------------------------------------------------------------------------
  // DPI: random numbers
  // ---------------------------------------------------------------------------
  import "DPI-C" function void tb_rand_seed(input int unsigned seed);
  import "DPI-C" function int unsigned tb_rand_u32();
  import "DPI-C" function int tb_rand_range(input int lo, input int hi);
  import "DPI-C" function int tb_rand_chance(input int percent);

  // ---------------------------------------------------------------------------
  // DPI: bit-true transmit model and DAC model
  // ---------------------------------------------------------------------------
  import "DPI-C" function chandle dm_tx_dpi_new(input int lanes);
  import "DPI-C" function void dm_tx_dpi_cycle(input chandle h, input int rst_n, input int presetn,
                                               input int tvalid,
                                               input bit [MODEL_TDATA_W-1:0] tdata,
                                               input int psel, input int penable,
                                               input int pwrite, input int paddr,
                                               input int pwdata, input int pstrb,
                                               output int tready,
                                               output bit [MODEL_DAC_W-1:0] dac,
                                               output int prdata, output int pready,
                                               output int pslverr, output int irq);
  import "DPI-C" function int dm_tx_dpi_y(input chandle h, input int pos);
  import "DPI-C" function int dm_tx_dpi_valid(input chandle h);

  import "DPI-C" function chandle dm_dac_dpi_new(input real compression, input real bow,
                                                 input real random_lsb, input int seed);
  import "DPI-C" function real dm_dac_dpi_out(input chandle h, input int code);
  import "DPI-C" function real dm_dac_dpi_static(input chandle h, input int code);
  import "DPI-C" function int dm_dac_dpi_fit(input chandle h, input int index);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int REG_ID                = 'h000;
  localparam int REG_CTRL              = 'h004;
  localparam int REG_ENC_CTRL          = 'h008;
  localparam int REG_UPDATE            = 'h00C;
  localparam int REG_STATUS            = 'h010;
  localparam int REG_IRQ_STATUS        = 'h014;
  localparam int REG_IRQ_ENABLE        = 'h018;
  localparam int REG_INFO              = 'h01C;
  localparam int REG_UNDERFLOWS        = 'h020;
  localparam int REG_UNDERFLOW_CTRL    = 'h024;
  localparam int REG_PRBS_SEED         = 'h030;
  localparam int REG_PATTERN_LO        = 'h038;
  localparam int REG_PATTERN_HI        = 'h03C;
  localparam int REG_COMMIT            = 'h040;
  localparam int REG_COMMIT_STATUS     = 'h044;
  localparam int REG_FFE_SHADOW_CURSOR = 'h048;
  localparam int REG_FFE_ACTIVE_CURSOR = 'h04C;
  localparam int REG_FFE_SHADOW_COEF   = 'h080;
  localparam int REG_FFE_ACTIVE_COEF   = 'h0A0;
  localparam int REG_PD_SHADOW         = 'h100;
  localparam int REG_PD_ACTIVE         = 'h180;

  localparam int TAPS                  = 8;
  localparam int PD_POINTS             = 17;

  // Fields
  localparam int unsigned CTRL_LANE_EN     = 'h1;
  localparam int unsigned ENC_PRECODE      = 'h10;
  localparam int unsigned UPDATE_APPLY     = 'h1;
  localparam int unsigned IRQ_UNDERFLOW    = 'h1;
  localparam int unsigned IRQ_FFE_DONE     = 'h2;
  localparam int unsigned IRQ_PD_DONE      = 'h4;
  localparam int unsigned COMMIT_FFE       = 'h1;
  localparam int unsigned COMMIT_PD        = 'h2;
  localparam int unsigned ID_VALUE         = 'h444D_5401;

  localparam int SOURCE_STREAM  = 0;
  localparam int SOURCE_PRBS    = 1;
  localparam int SOURCE_PATTERN = 2;

  // Every mapped word address
  function automatic int mapped(int addr);
    int word = addr & 'hFFC;
    if (word inside {REG_ID, REG_CTRL, REG_ENC_CTRL, REG_UPDATE, REG_STATUS, REG_IRQ_STATUS,
                     REG_IRQ_ENABLE, REG_INFO, REG_UNDERFLOWS, REG_UNDERFLOW_CTRL,
                     REG_PRBS_SEED, REG_PATTERN_LO, REG_PATTERN_HI, REG_COMMIT,
                     REG_COMMIT_STATUS, REG_FFE_SHADOW_CURSOR, REG_FFE_ACTIVE_CURSOR})
      return 1;
    if (word >= REG_FFE_SHADOW_COEF && word < REG_FFE_ACTIVE_COEF + 4 * TAPS) return 1;
    if (word >= REG_PD_SHADOW && word < REG_PD_SHADOW + 4 * PD_POINTS) return 1;
    if (word >= REG_PD_ACTIVE && word < REG_PD_ACTIVE + 4 * PD_POINTS) return 1;
    return 0;
  endfunction

  function automatic int read_only(int addr);
    int word = addr & 'hFFC;
    if (word inside {REG_ID, REG_STATUS, REG_INFO, REG_UNDERFLOWS, REG_COMMIT_STATUS,
                     REG_FFE_ACTIVE_CURSOR})
      return 1;
    if (word >= REG_FFE_ACTIVE_COEF && word < REG_FFE_ACTIVE_COEF + 4 * TAPS) return 1;
    if (word >= REG_PD_ACTIVE && word < REG_PD_ACTIVE + 4 * PD_POINTS) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Test status
  // ---------------------------------------------------------------------------
  class tb_log;
    static int     errors;
    static int     max_errors = 20;
    static longint cycle;

    static function void error(string message);
      errors++;
      if (errors <= max_errors) $display("ERROR   cycle %0d: %s", cycle, message);
      if (errors == max_errors) $display("ERROR   further errors are counted, not shown");
    endfunction

    static function void info(string message);
      $display("INFO    cycle %0d: %s", cycle, message);
    endfunction

    static function void figure(string message);
      $display("FIGURE  %s", message);
    endfunction

    static function void check(bit pass, string message);
      if (!pass) error(message);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  class tb_tx_apb;
    typedef enum {
      APB_IDLE,
      APB_SETUP,
      APB_ACCESS
    } phase_e;

    tx_vif_t               vif;
    phase_e                phase;
    bit                    write;
    bit [APB_ADDR_W-1:0]   addr;
    bit [APB_DATA_W-1:0]   wdata;
    bit [APB_STRB_W-1:0]   strb;

    // Completion of the last transfer
    bit                    done;
    bit [APB_DATA_W-1:0]   rdata;
    bit                    err;
    longint                access_cycle;
    int                    transfers;

    function new(tx_vif_t vif);
      this.vif = vif;
      phase    = APB_IDLE;
    endfunction

    function void start(bit write, int addr, int unsigned wdata, bit [APB_STRB_W-1:0] strb);
      this.write = write;
      this.addr  = APB_ADDR_W'(addr);
      this.wdata = write ? wdata : tb_rand_u32();
      this.strb  = write ? strb : 4'(tb_rand_u32());
      phase      = APB_SETUP;
      done       = 0;
    endfunction

    function bit busy();
      return phase != APB_IDLE;
    endfunction

    // Idle cycles carry random address and data, so nothing may rely on them
    function void drive();
      vif.pprot = 3'(tb_rand_u32());
      if (phase == APB_IDLE) begin
        vif.psel    = 1'b0;
        vif.penable = 1'b0;
        vif.pwrite  = 1'(tb_rand_u32());
        vif.paddr   = APB_ADDR_W'(tb_rand_u32());
        vif.pwdata  = tb_rand_u32();
        vif.pstrb   = 4'(tb_rand_u32());
      end else begin
        vif.psel    = 1'b1;
        vif.penable = phase == APB_ACCESS;
        vif.pwrite  = write;
        vif.paddr   = addr;
        vif.pwdata  = wdata;
        vif.pstrb   = strb;
      end
    endfunction

    function void sample(longint cycle);
      if (phase == APB_ACCESS && vif.pready) begin
        done         = 1;
        rdata        = vif.prdata;
        err          = vif.pslverr;
        access_cycle = cycle;
        transfers++;
      end
    endfunction

    function void advance();
      if (phase == APB_SETUP) phase = APB_ACCESS;
      else if (phase == APB_ACCESS && done) phase = APB_IDLE;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Stream source
  // ---------------------------------------------------------------------------
  // A beat that is not taken stays on the port unchanged, and tvalid only
  // falls after a beat was taken, as AXI4-Stream requires.
  class tb_tx_stream;
    tx_vif_t            vif;
    int                 valid_percent = 100;
    bit                 hold_low;
    bit                 tvalid;
    bit [TDATA_W-1:0]   tdata;
    bit                 accepted;
    longint             beats;

    function new(tx_vif_t vif);
      this.vif = vif;
    endfunction

    function bit [TDATA_W-1:0] random_data();
      bit [TDATA_W-1:0] data;
      for (int word = 0; word < (TDATA_W + 31) / 32; word++)
        data[word*32+:32] = tb_rand_u32();
      return data;
    endfunction

    function void drive();
      if (!(tvalid && !accepted)) begin
        tvalid = !hold_low && tb_rand_chance(valid_percent) != 0;
        tdata  = random_data();
      end
      vif.tvalid = tvalid;
      vif.tdata  = tdata;
    endfunction

    function void sample();
      accepted = tvalid && vif.tready;
      if (accepted) beats++;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Cycle watchdog
  // ---------------------------------------------------------------------------
  class tb_tx_watchdog;
    tx_vif_t  vif;
    longint   limit;
    longint   count;

    function new(tx_vif_t vif, longint limit);
      this.vif   = vif;
      this.limit = limit;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        count++;
        if (count > limit) begin
          $display("ERROR   watchdog: no end after %0d cycles", limit);
          $display("TEST FAILED");
          $fatal(1, "watchdog expired");
        end
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Environment and scoreboard
  // ---------------------------------------------------------------------------
  class tb_tx_env;
    tx_vif_t                 vif;
    tb_tx_apb                apb;
    tb_tx_stream             stream;
    tb_tx_watchdog           dog;
    chandle                  model;

    bit                      rst_n;
    bit                      presetn;
    longint                  cycle;
    bit                      trace;

    // Model outputs of the cycle
    int                      exp_tready;
    bit [MODEL_DAC_W-1:0]    exp_dac;
    int                      exp_prdata;
    int                      exp_pready;
    int                      exp_pslverr;
    int                      exp_irq;

    // Counts
    longint                  cycles_compared;
    longint                  vectors_live;
    longint                  apb_compared;
    longint                  mismatches;
    longint                  irq_cycles;
    longint                  refused;

    // DAC vectors and accepted beats by cycle, kept while record is set
    bit                      record;
    bit [DAC_BITS-1:0]       dac_history[longint];
    bit [TDATA_W-1:0]        beat_history[longint];

    // Live DAC vectors and accepted beats in order, kept while collect is set
    bit                      collect;
    bit [DAC_BITS-1:0]       live_vectors[$];
    bit [TDATA_W-1:0]        beats_taken[$];

    function new(tx_vif_t vif, longint limit);
      this.vif = vif;
      apb      = new(vif);
      stream   = new(vif);
      dog      = new(vif, limit);
      model    = dm_tx_dpi_new(LANES);
      init_ports();
    endfunction

    // Ports are driven from time 0, so the first clock edge sees both resets
    function void init_ports();
      vif.rst_n   = 1'b0;
      vif.presetn = 1'b0;
      vif.tvalid  = 1'b0;
      vif.tdata   = '0;
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.pprot   = '0;
    endfunction

    // -------------------------------------------------------------------------
    // One lane cycle
    // -------------------------------------------------------------------------
    // Inputs change at the falling edge and the model takes the same values.
    // Outputs are read a quarter cycle later, once the combinational tready
    // and read data have settled.
    task step();
      bit [MODEL_TDATA_W-1:0] model_tdata;

      @(negedge vif.clk);
      tb_log::cycle = cycle;
      vif.rst_n   = rst_n;
      vif.presetn = presetn;
      apb.drive();
      stream.drive();

      model_tdata = '0;
      model_tdata[TDATA_W-1:0] = vif.tdata;
      dm_tx_dpi_cycle(model, int'(rst_n), int'(presetn), int'(vif.tvalid), model_tdata,
                      int'(vif.psel), int'(vif.penable), int'(vif.pwrite), int'(vif.paddr),
                      int'(vif.pwdata), int'(vif.pstrb), exp_tready, exp_dac, exp_prdata,
                      exp_pready, exp_pslverr, exp_irq);
      #0.5;

      compare();
      apb.sample(cycle);
      if (trace && apb.phase == tb_tx_apb::APB_ACCESS && apb.done)
        tb_log::info($sformatf("APB %s 0x%03h data 0x%08h strobes %b pslverr %b, rst_n %b presetn %b",
                               apb.write ? "write" : "read", apb.addr,
                               apb.write ? apb.wdata : apb.rdata, apb.strb, apb.err, rst_n, presetn));
      stream.sample();
      if (record) begin
        dac_history[cycle] = vif.dac_code;
        if (stream.accepted) beat_history[cycle] = stream.tdata;
      end
      if (collect) begin
        if (live()) live_vectors.push_back(vif.dac_code);
        if (stream.accepted) beats_taken.push_back(stream.tdata);
      end
      apb.advance();
      cycle++;
    endtask

    task run(longint cycles);
      repeat (cycles) step();
    endtask

    function void mismatch(string message);
      mismatches++;
      tb_log::error(message);
    endfunction

    function void compare();
      bit    access = vif.psel && vif.penable;
      string what   = !access ? "no access" : vif.pwrite ? "write" : "read";

      cycles_compared++;
      if (vif.tready !== 1'(exp_tready))
        mismatch($sformatf("s_axis_tready %b, model %0d", vif.tready, exp_tready));
      if (vif.irq !== 1'(exp_irq)) mismatch($sformatf("irq %b, model %0d", vif.irq, exp_irq));
      if (exp_irq != 0) irq_cycles++;
      if (vif.pready !== 1'(exp_pready))
        mismatch($sformatf("pready %b, model %0d", vif.pready, exp_pready));

      // Read data and error are defined outside an access phase and in an
      // access phase that completes, and nowhere else
      if (!access || exp_pready != 0) begin
        if (vif.prdata !== APB_DATA_W'(exp_prdata))
          mismatch($sformatf("prdata 0x%08h, model 0x%08h (%s 0x%03h)", vif.prdata, exp_prdata,
                             what, vif.paddr));
        if (vif.pslverr !== 1'(exp_pslverr))
          mismatch($sformatf("pslverr %b, model %0d (%s 0x%03h)", vif.pslverr, exp_pslverr,
                             what, vif.paddr));
        if (access) apb_compared++;
        if (access && exp_pslverr != 0) refused++;
      end

      if (vif.dac_code !== exp_dac[DAC_BITS-1:0]) begin
        int shown = 0;
        for (int position = 0; position < LANES && shown < 4; position++) begin
          logic [7:0] seen     = vif.dac_code[8*position+:8];
          logic [7:0] expected = exp_dac[8*position+:8];
          if (seen !== expected) begin
            mismatch($sformatf("dac_code position %0d: %0d, model %0d", position,
                               $signed(seen), $signed(expected)));
            shown++;
          end
        end
      end
      if (dm_tx_dpi_valid(model) != 0) vectors_live++;
    endfunction

    // The model's vector of the cycle is not squelched
    function bit live();
      return dm_tx_dpi_valid(model) != 0;
    endfunction

    // -------------------------------------------------------------------------
    // Register access
    // -------------------------------------------------------------------------
    task wait_apb();
      while (apb.busy()) step();
    endtask

    task write(int addr, int unsigned data, bit [3:0] strb = 4'hf);
      wait_apb();
      apb.start(1, addr, data, strb);
      wait_apb();
    endtask

    // The expected PSLVERR is the datasheet's rule as the test states it.
    // The model's value is compared in every cycle as well.
    task write_check(int addr, int unsigned data, bit expect_err, string what,
                     bit [3:0] strb = 4'hf);
      write(addr, data, strb);
      if (apb.err !== expect_err)
        tb_log::error($sformatf("%s: write 0x%03h pslverr %0b, expected %0b", what, addr,
                                apb.err, expect_err));
    endtask

    task read(int addr, output int unsigned data);
      wait_apb();
      apb.start(0, addr, 0, 0);
      wait_apb();
      data = apb.rdata;
    endtask

    task read_check(int addr, int unsigned expected, string what,
                    int unsigned mask = 32'hffff_ffff, bit expect_err = 0);
      int unsigned data;
      read(addr, data);
      if (apb.err !== expect_err)
        tb_log::error($sformatf("%s: read 0x%03h pslverr %0b, expected %0b", what, addr, apb.err,
                                expect_err));
      if ((data & mask) !== (expected & mask))
        tb_log::error($sformatf("%s: read 0x%03h gave 0x%08h, expected 0x%08h", what, addr,
                                data & mask, expected & mask));
    endtask

    // -------------------------------------------------------------------------
    // Resets
    // -------------------------------------------------------------------------
    task reset_both(int cycles = 4);
      rst_n   = 0;
      presetn = 0;
      run(cycles);
      rst_n   = 1;
      presetn = 1;
    endtask
  endclass

endpackage
