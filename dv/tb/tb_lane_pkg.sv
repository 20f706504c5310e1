// =============================================================================
// tb_lane_pkg.sv : lane testbench components and environment
// =============================================================================

`timescale 1ns / 10ps

package tb_lane_pkg;

  import dm_pkg::*;

  // A reduced width (+define+TB_LANES=32) shortens debug builds
`ifdef TB_LANES
  localparam int LANES    = `TB_LANES;
`else
  localparam int LANES    = LANE_WIDTH_DEFAULT;
`endif

  // Trellis of the lane build (+define+TB_MLSE_STATES=8 for the eight-state lane)
`ifdef TB_MLSE_STATES
  localparam int BUILD_STATES = `TB_MLSE_STATES;
`else
  localparam int BUILD_STATES = 4;
`endif
  localparam bit WIDE_BUILD    = BUILD_STATES == 8;
  localparam int TABLE_ENTRIES = WIDE_BUILD ? MLSE_WIDE_ENTRIES : LEVEL_ENTRIES;
  localparam int LEVEL_FIRST   = WIDE_BUILD ? 2 : 1;

  // Eight-state registers and fields of the datasheet
  localparam int          ADDR_LEVEL_WIDE   = 'hb00;
  localparam int          WIDE_ENTRIES      = 64;
  localparam int          BETA_LSB          = 24;
  localparam int unsigned BETA_MASK         = 32'hff00_0000;
  localparam int          STATES_LSB        = 8;
  localparam int unsigned STATES_MASK       = 32'h0000_0f00;
  localparam int ADC_W    = LANES * SAMPLE_W;
  localparam int TDATA_W  = LANES * SYM_W;
  localparam int TUSER_W  = LANES + TUSER_STATUS_W;
  localparam int TRIMS_W  = SLICES * TRIM_W;
  localparam int Y_BITS   = LANES * Y_W;
  localparam int SYM_BITS = LANES * SYM_W;

  typedef virtual tb_lane_if #(.LANES(LANES)) lane_vif_t;

  // ---------------------------------------------------------------------------
  // DPI: random numbers
  // ---------------------------------------------------------------------------
  import "DPI-C" function void tb_rand_seed(input int unsigned seed);
  import "DPI-C" function int unsigned tb_rand_u32();
  import "DPI-C" function int tb_rand_range(input int lo, input int hi);
  import "DPI-C" function int tb_rand_chance(input int percent);

  // ---------------------------------------------------------------------------
  // DPI: channel, ADC and phase interpolator
  // ---------------------------------------------------------------------------
  import "DPI-C" function int tb_chan_open(input int profile, input int unsigned seed,
                                           input int lanes);
  import "DPI-C" function string tb_chan_name(input int profile);
  import "DPI-C" function real tb_chan_snr_ber1e4(input int profile);
  import "DPI-C" function void tb_chan_set_snr(input real snr_db);
  import "DPI-C" function void tb_chan_set_los(input int on);
  import "DPI-C" function void tb_chan_set_precoder(input int on);
  import "DPI-C" function void tb_chan_set_burst(input longint start, input int length);
  import "DPI-C" function void tb_chan_set_saturate(input int slice, input int mode);
  import "DPI-C" function void tb_chan_set_early(input int slice, input int early);
  import "DPI-C" function void tb_chan_set_slice_offset(input int slice, input real lsb);
  import "DPI-C" function void tb_chan_set_slice_gain(input int slice, input real gain);
  import "DPI-C" function void tb_chan_set_slice_skew(input int slice, input real ui);
  import "DPI-C" function void tb_chan_draw_mismatch(input int unsigned seed);
  import "DPI-C" function real tb_chan_slice_offset(input int slice);
  import "DPI-C" function real tb_chan_slice_gain(input int slice);
  import "DPI-C" function real tb_chan_slice_skew(input int slice);
  import "DPI-C" function void tb_chan_step(input int pi_code, input bit [TRIMS_W-1:0] skew_trim,
                                            output bit [ADC_W-1:0] samples);
  import "DPI-C" function longint tb_chan_vectors();
  import "DPI-C" function longint tb_chan_symbol_offset();
  import "DPI-C" function int tb_chan_design(input int cursor);
  import "DPI-C" function int tb_chan_design_coef(input int tap);
  import "DPI-C" function int tb_chan_design_scale();
  import "DPI-C" function int tb_chan_design_scaled(input int cursor, input int scale);
  import "DPI-C" function int tb_chan_bit_errors(input longint first,
                                                 input bit [TDATA_W-1:0] data);

  // Clock offset and start phase, kept beside the channel model
  import "DPI-C" function void tb_loops_set_ppm(input real ppm);
  import "DPI-C" function void tb_loops_set_phase(input real ui);
  import "DPI-C" function real tb_loops_symbol_phase();

  // ---------------------------------------------------------------------------
  // DPI: register header
  // ---------------------------------------------------------------------------
  import "DPI-C" function int tb_reg_count();
  import "DPI-C" function string tb_reg_name(input int index);
  import "DPI-C" function int tb_reg_addr(input string name);
  import "DPI-C" function int tb_reg_entries(input string name);
  import "DPI-C" function int unsigned tb_reg_reset(input string name, input int entry);
  import "DPI-C" function int tb_reg_access(input string name);
  import "DPI-C" function int unsigned tb_reg_mask(input string name);
  import "DPI-C" function int tb_reg_sign_bits(input string name);
  import "DPI-C" function int tb_reg_map_size();
  import "DPI-C" function int tb_reg_cal_range_base();
  import "DPI-C" function int tb_reg_mon_range_end();
  import "DPI-C" function int tb_reg_mapped(input int addr);
  import "DPI-C" function int tb_field_lsb(input string name);
  import "DPI-C" function int unsigned tb_field_mask(input string name);

  // Access types as the shim returns them
  localparam int ACC_RW  = 0;
  localparam int ACC_RO  = 1;
  localparam int ACC_WO  = 2;
  localparam int ACC_W1C = 3;

  // ---------------------------------------------------------------------------
  // DPI: bit-true lane model
  // ---------------------------------------------------------------------------
  import "DPI-C" function int tb_bt_open(input int lanes);
  import "DPI-C" function void dm_dpi_set_states(input int states);
  import "DPI-C" function void tb_bt_set_options(input int options);
  import "DPI-C" function void tb_bt_begin(input int rst_n, input int presetn);
  import "DPI-C" function int tb_bt_apb(input int write, input int addr, input int unsigned wdata,
                                        input int strb, output int unsigned prdata,
                                        output int unsigned prdata_mask, output int pslverr,
                                        output int pslverr_known);
  import "DPI-C" function int tb_bt_read_ok(input int addr, input int unsigned seen);
  import "DPI-C" function void tb_bt_sample(input bit [ADC_W-1:0] adc);
  import "DPI-C" function void tb_bt_end(input int tready);
  import "DPI-C" function longint tb_bt_cycle();
  import "DPI-C" function int tb_bt_ports(output bit [PI_W-1:0] pi_code,
                                          output bit [TRIMS_W-1:0] skew_trim, output int irq,
                                          output int irq_known, output longint vector,
                                          output int status, output bit [TDATA_W-1:0] tdata,
                                          output bit [TUSER_W-1:0] tuser);
  import "DPI-C" function int tb_bt_ffe(output longint vector, output bit [Y_BITS-1:0] y);
  import "DPI-C" function int tb_bt_early(output longint vector, output bit [Y_BITS-1:0] y,
                                          output bit [SYM_BITS-1:0] sym,
                                          output bit [LANES-1:0] rel);
  import "DPI-C" function int tb_bt_late(output longint vector, output int mlse,
                                         output bit [Y_BITS-1:0] y,
                                         output bit [SYM_BITS-1:0] sym,
                                         output bit [LANES-1:0] rel);
  import "DPI-C" function int tb_bt_occupancy();
  import "DPI-C" function int tb_bt_out_active();
  import "DPI-C" function int unsigned tb_bt_out_drops();
  import "DPI-C" function int tb_bt_los();
  import "DPI-C" function int tb_bt_prbs_locked();
  import "DPI-C" function int unsigned tb_bt_prbs_errors();
  import "DPI-C" function int unsigned tb_bt_prbs_beats();
  import "DPI-C" function int tb_bt_owner();
  import "DPI-C" function int tb_bt_pending();
  import "DPI-C" function int tb_bt_last_source();
  import "DPI-C" function int tb_bt_commit_count();
  import "DPI-C" function int tb_bt_active_cursor();
  import "DPI-C" function int tb_bt_active_coef(input int tap);

  // ---------------------------------------------------------------------------
  // DPI: MLSE and level estimator
  // ---------------------------------------------------------------------------
  import "DPI-C" function int tb_bt_mlse(output longint vector, output bit [SYM_BITS-1:0] sym,
                                         output bit [LANES-1:0] rel);
  import "DPI-C" function int unsigned tb_bt_mlse_merges();
  import "DPI-C" function int unsigned tb_bt_mlse_vectors();
  import "DPI-C" function int tb_bt_level_entry(input int index);

  // Full-length Viterbi run over the pushed late-tap vectors
  import "DPI-C" function void tb_viterbi_reset(input int shift);
  import "DPI-C" function void tb_viterbi_table(input int index, input int value);
  import "DPI-C" function void tb_viterbi_push(input longint vector, input bit [Y_BITS-1:0] y,
                                               input bit [SYM_BITS-1:0] lane_sym,
                                               input int lane_mlse);
  import "DPI-C" function int tb_viterbi_finish(output longint blocks,
                                                output longint deficit_events,
                                                output longint merge_events,
                                                output longint mismatched_blocks);

  // ---------------------------------------------------------------------------
  // Test status
  // ---------------------------------------------------------------------------
  class tb_log;
    static int errors;
    static int max_errors = 20;
    static longint cycle;

    static function void error(string message);
      errors++;
      if (errors <= max_errors) $display("ERROR   cycle %0d: %s", cycle, message);
      if (errors == max_errors) $display("ERROR   further mismatches are counted, not shown");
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
  // Register names from the C header
  // ---------------------------------------------------------------------------
  class tb_regs;
    static int ID, CTRL, DP_CTRL, UPDATE, STATUS, IRQ_STATUS, IRQ_ENABLE;
    static int LOS_THRESH, LOS_TIME;
    static int SLICER_THR_LO, SLICER_THR_MID, SLICER_THR_HI, SLICER_CFG;
    static int PRBS_CFG, PRBS_ERRORS, PRBS_BEATS, PRBS_CTRL;
    static int OUT_STATUS, OUT_DROPS, OUT_CTRL, PI_MANUAL;
    static int COEF_CMD, COEF_STATUS, SHADOW_CURSOR, STAGING_CURSOR;
    static int ACTIVE_CURSOR, PRESET_CURSOR;
    static int INGRESS_SLICE, SKEW_TRIM, SHADOW_COEF, STAGING_COEF;
    static int ACTIVE_COEF, PRESET_COEF;
    static int MLSE_CTRL, MLSE_CFG, MLSE_MERGES, MLSE_VECTORS, MLSE_CMD;
    static int LEVEL_CTRL, LEVEL_INIT, LEVEL_CMD, LEVEL_TABLE;
    static int CAL_CTRL, CAL_SAT, CAL_STATUS, CAL_SATURATED, CAL_UPDATES;
    static int CAL_SLICE, CAL_VALUE;
    static int LEVEL_WIDE;

    static function int need(string name);
      int address = tb_reg_addr(name);
      if (address < 0) tb_log::error($sformatf("register %s missing from the header", name));
      return address;
    endfunction

    static function void load();
      ID             = need("ID");
      CTRL           = need("CTRL");
      DP_CTRL        = need("DP_CTRL");
      UPDATE         = need("UPDATE");
      STATUS         = need("STATUS");
      IRQ_STATUS     = need("IRQ_STATUS");
      IRQ_ENABLE     = need("IRQ_ENABLE");
      LOS_THRESH     = need("LOS_THRESH");
      LOS_TIME       = need("LOS_TIME");
      SLICER_THR_LO  = need("SLICER_THR_LO");
      SLICER_THR_MID = need("SLICER_THR_MID");
      SLICER_THR_HI  = need("SLICER_THR_HI");
      SLICER_CFG     = need("SLICER_CFG");
      PRBS_CFG       = need("PRBS_CFG");
      PRBS_ERRORS    = need("PRBS_ERRORS");
      PRBS_BEATS     = need("PRBS_BEATS");
      PRBS_CTRL      = need("PRBS_CTRL");
      OUT_STATUS     = need("OUT_STATUS");
      OUT_DROPS      = need("OUT_DROPS");
      OUT_CTRL       = need("OUT_CTRL");
      PI_MANUAL      = need("PI_MANUAL");
      COEF_CMD       = need("COEF_CMD");
      COEF_STATUS    = need("COEF_STATUS");
      SHADOW_CURSOR  = need("SHADOW_CURSOR");
      STAGING_CURSOR = need("STAGING_CURSOR");
      ACTIVE_CURSOR  = need("ACTIVE_CURSOR");
      PRESET_CURSOR  = need("PRESET_CURSOR");
      INGRESS_SLICE  = need("INGRESS_SLICE");
      SKEW_TRIM      = need("SKEW_TRIM");
      SHADOW_COEF    = need("SHADOW_COEF");
      STAGING_COEF   = need("STAGING_COEF");
      ACTIVE_COEF    = need("ACTIVE_COEF");
      PRESET_COEF    = need("PRESET_COEF");
      MLSE_CTRL      = need("MLSE_CTRL");
      MLSE_CFG       = need("MLSE_CFG");
      MLSE_MERGES    = need("MLSE_MERGES");
      MLSE_VECTORS   = need("MLSE_VECTORS");
      MLSE_CMD       = need("MLSE_CMD");
      LEVEL_CTRL     = need("LEVEL_CTRL");
      LEVEL_INIT     = need("LEVEL_INIT");
      LEVEL_CMD      = need("LEVEL_CMD");
      LEVEL_TABLE    = need("LEVEL_TABLE");
      CAL_CTRL       = need("CAL_CTRL");
      CAL_SAT        = need("CAL_SAT");
      CAL_STATUS     = need("CAL_STATUS");
      CAL_SATURATED  = need("CAL_SATURATED");
      CAL_UPDATES    = need("CAL_UPDATES");
      CAL_SLICE      = need("CAL_SLICE");
      CAL_VALUE      = need("CAL_VALUE");

      // The wide table is placed by the datasheet, and the header must agree
      LEVEL_WIDE     = ADDR_LEVEL_WIDE;
      if (tb_reg_addr("LEVEL_WIDE") >= 0 && tb_reg_addr("LEVEL_WIDE") != ADDR_LEVEL_WIDE)
        tb_log::error($sformatf("LEVEL_WIDE at 0x%03h in the header table, datasheet 0x%03h",
                                tb_reg_addr("LEVEL_WIDE"), ADDR_LEVEL_WIDE));
    endfunction

    // Level table entry i of the build, through LEVEL_WIDE in the
    // eight-state build and LEVEL_TABLE in the four-state one
    static function int table_entry(int index);
      return WIDE_BUILD ? LEVEL_WIDE + 4 * index : LEVEL_TABLE + 4 * index;
    endfunction

    // Field value placed at its position, by "REGISTER.FIELD"
    static function int unsigned field(string name, int unsigned value = 1);
      int lsb = tb_field_lsb(name);
      if (lsb < 0) begin
        tb_log::error($sformatf("field %s missing from the header", name));
        return 0;
      end
      return (value << lsb) & tb_field_mask(name);
    endfunction

    static function int unsigned get(string name, int unsigned word);
      int lsb = tb_field_lsb(name);
      if (lsb < 0) begin
        tb_log::error($sformatf("field %s missing from the header", name));
        return 0;
      end
      return (word & tb_field_mask(name)) >> lsb;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  class tb_apb_master;
    typedef enum {
      APB_IDLE,
      APB_SETUP,
      APB_ACCESS
    } phase_e;

    lane_vif_t                  vif;
    phase_e                     phase;
    bit                         write;
    bit [APB_ADDR_W-1:0]        addr;
    bit [APB_DATA_W-1:0]        wdata;
    bit [APB_STRB_W-1:0]        strb;

    // Completion of the last transfer
    bit                         done;
    bit [APB_DATA_W-1:0]        rdata;
    bit                         err;
    longint                     access_cycle;
    int                         transfers;

    function new(lane_vif_t vif);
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
      vif.pprot <= 3'(tb_rand_u32());
      case (phase)
        APB_IDLE: begin
          vif.psel    <= 1'b0;
          vif.penable <= 1'b0;
          vif.pwrite  <= 1'(tb_rand_u32());
          vif.paddr   <= APB_ADDR_W'(tb_rand_u32());
          vif.pwdata  <= tb_rand_u32();
          vif.pstrb   <= 4'(tb_rand_u32());
        end
        APB_SETUP, APB_ACCESS: begin
          vif.psel    <= 1'b1;
          vif.penable <= phase == APB_ACCESS;
          vif.pwrite  <= write;
          vif.paddr   <= addr;
          vif.pwdata  <= wdata;
          vif.pstrb   <= strb;
        end
        default: ;
      endcase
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
  // ADC driver fed from the channel model
  // ---------------------------------------------------------------------------
  class tb_adc_driver;
    lane_vif_t              vif;
    bit [ADC_W-1:0]         vector;
    bit                     phase_valid;
    longint                 chan_vector[longint];  // lane cycle to channel vector
    longint                 symbol_offset[longint];
    real                    symbol_phase[longint];
    int                     history = 4096;

    // Samples drawn uniform in -noise_span to +noise_span in place of the
    // channel's, while it is above 0. The channel still steps, so its
    // vector count stays aligned with the lane cycles.
    int                     noise_span;

    function new(lane_vif_t vif);
      this.vif = vif;
    endfunction

    // The vector of a cycle is sampled at the phase and trims the lane
    // commands in that same cycle.
    function void drive(longint cycle);
      int code = phase_valid ? int'(vif.pi_code) : 0;
      chan_vector[cycle]   = tb_chan_vectors();
      symbol_offset[cycle] = tb_chan_symbol_offset();
      symbol_phase[cycle]  = tb_loops_symbol_phase();
      tb_chan_step(code, phase_valid ? vif.skew_trim : '0, vector);
      if (noise_span > 0)
        for (int p = 0; p < LANES; p++)
          vector[SAMPLE_W*p+:SAMPLE_W] = SAMPLE_W'(tb_rand_range(-noise_span, noise_span));
      vif.adc_sample <= vector;
      if (chan_vector.exists(cycle - history)) begin
        chan_vector.delete(cycle - history);
        symbol_offset.delete(cycle - history);
        symbol_phase.delete(cycle - history);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // AXI4-Stream sink
  // ---------------------------------------------------------------------------
  typedef struct {
    longint              cycle;
    bit [TDATA_W-1:0]    tdata;
    bit [TUSER_W-1:0]    tuser;
  } tb_beat_t;

  class tb_axis_sink;
    typedef enum {
      READY_HIGH,
      READY_LOW,
      READY_CONTRACT,
      READY_RANDOM
    } mode_e;

    lane_vif_t    vif;
    mode_e        mode;
    int           percent;        // chance of a stall cycle
    int           budget;         // stall cycles left in the contract
    bit           ready;
    int           beats;
    int           stalls;
    int           valid_cycles;
    tb_beat_t     last;
    bit           accepted;

    function new(lane_vif_t vif);
      this.vif = vif;
      mode     = READY_HIGH;
      budget   = OUT_FIFO_DEPTH;
    endfunction

    // Stall cycles count only with a beat waiting, so the budget is spent at
    // the sample point and the contract holds however the lane behaves.
    function void drive();
      case (mode)
        READY_HIGH:     ready = 1;
        READY_LOW:      ready = 0;
        READY_CONTRACT: ready = !(budget > 0 && tb_rand_chance(percent));
        READY_RANDOM:   ready = !tb_rand_chance(percent);
        default:        ready = 1;
      endcase
      vif.tready <= ready;
    endfunction

    function void sample(longint cycle);
      accepted = 0;
      if (vif.tvalid) valid_cycles++;
      if (vif.tvalid && !ready) begin
        stalls++;
        if (mode == READY_CONTRACT && budget > 0) budget--;
      end
      if (vif.tvalid && ready) begin
        accepted   = 1;
        last.cycle = cycle;
        last.tdata = vif.tdata;
        last.tuser = vif.tuser;
        beats++;
      end
    endfunction

    function void set_contract(int percent);
      mode         = READY_CONTRACT;
      this.percent = percent;
      budget       = OUT_FIFO_DEPTH;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Cycle watchdog
  // ---------------------------------------------------------------------------
  class tb_watchdog;
    lane_vif_t  vif;
    longint     limit;
    longint     count;

    function new(lane_vif_t vif, longint limit);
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
  // Scoreboard against the bit-true model
  // ---------------------------------------------------------------------------
  class tb_scoreboard;
    lane_vif_t            vif;
    tb_adc_driver         adc;

    // Decoded data is checked against the transmitter only where the test
    // expects a clean eye
    bit                   check_data;

    // Expected port values of the cycle
    bit [PI_W-1:0]        exp_pi_code;
    bit [TRIMS_W-1:0]     exp_skew_trim;
    int                   exp_irq;
    int                   exp_irq_known;
    bit                   exp_tvalid;
    longint               exp_vector;
    int                   exp_status;
    bit [TDATA_W-1:0]     exp_tdata;
    bit [TUSER_W-1:0]     exp_tuser;

    // Last APB access as the model saw it
    bit                   apb_seen;
    int unsigned          apb_prdata;
    int unsigned          apb_mask;
    int                   apb_pslverr;
    int                   apb_pslverr_known;

    // Counts
    longint               vectors_ffe;
    longint               vectors_early;
    longint               vectors_mlse;
    longint               vectors_late;
    longint               beats_compared;
    longint               apb_compared;
    longint               apb_tolerant;
    longint               mismatches;
    longint               last_beat_vector;

    // Decoded data against the transmitter
    longint               data_beats;
    longint               data_bits;
    longint               data_errors;
    longint               data_skipped;
    int                   data_delta;
    bit                   data_aligned;

    // Under clock recovery the channel's rounded offset can toggle where the
    // lock point sits near half a UI, so it is taken around the lock point
    bit                   data_centred;
    real                  data_centre;

    function new(lane_vif_t vif, tb_adc_driver adc);
      this.vif         = vif;
      this.adc         = adc;
      last_beat_vector = -1;
    endfunction

    function void fail(string what);
      mismatches++;
      tb_log::error(what);
    endfunction

    // -------------------------------------------------------------------------
    // One cycle, in the model's order
    // -------------------------------------------------------------------------
        // The lane holds its random initial state until the first clock edge, so
    // the cycle before that edge is not compared.
    bit first_cycle = 1;

    function void evaluate(bit rst_n, bit presetn, bit [ADC_W-1:0] adc_vector,
                           tb_axis_sink sink);
      tb_bt_begin(rst_n, presetn);
      if (!first_cycle) compare_apb();
      tb_bt_sample(adc_vector);
      if (!first_cycle) begin
        compare_ports(sink);
`ifndef DM_NETLIST
        compare_points();
`endif
        check_beat(sink);
      end
      tb_bt_end(sink.ready);
      first_cycle = 0;
    endfunction

    // -------------------------------------------------------------------------
    // APB access phase
    // -------------------------------------------------------------------------
    function void compare_apb();
      int ready;
      apb_seen = 0;
      if (!(vif.psel && vif.penable)) return;
      ready = tb_bt_apb(vif.pwrite, int'(vif.paddr), vif.pwdata, int'(vif.pstrb), apb_prdata,
                        apb_mask, apb_pslverr, apb_pslverr_known);
      if (vif.pready !== 1'(ready)) begin
        fail($sformatf("pready %0b, model %0b, at 0x%03h", vif.pready, ready, vif.paddr));
        return;
      end
      if (!ready) return;
      apb_seen = 1;
      apb_compared++;
      if (apb_pslverr_known && vif.pslverr !== 1'(apb_pslverr))
        fail($sformatf("pslverr %0b, model %0b, %s 0x%03h data 0x%08h strb %04b", vif.pslverr,
                       apb_pslverr, vif.pwrite ? "write" : "read", vif.paddr, vif.pwdata,
                       vif.pstrb));
      if (vif.pwrite) return;
      if ((vif.prdata & apb_mask) !== (apb_prdata & apb_mask))
        fail($sformatf("read 0x%03h gave 0x%08h, model 0x%08h (bits 0x%08h exact)", vif.paddr,
                       vif.prdata, apb_prdata, apb_mask));
      else if (apb_mask != 32'hffff_ffff) begin
        apb_tolerant++;
        if (!tb_bt_read_ok(int'(vif.paddr), vif.prdata))
          fail($sformatf("read 0x%03h gave 0x%08h, no recent model value matches (0x%08h now)",
                         vif.paddr, vif.prdata, apb_prdata));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Register outputs, interrupt and stream port
    // -------------------------------------------------------------------------
    function void compare_ports(tb_axis_sink sink);
      exp_tvalid = 1'(tb_bt_ports(exp_pi_code, exp_skew_trim, exp_irq, exp_irq_known, exp_vector,
                                  exp_status, exp_tdata, exp_tuser));
      if (vif.pi_code !== exp_pi_code)
        fail($sformatf("pi_code %0d, model %0d", vif.pi_code, exp_pi_code));
      if (vif.skew_trim !== exp_skew_trim) fail("skew_trim differs from the model");
      if (exp_irq_known && vif.irq !== 1'(exp_irq))
        fail($sformatf("irq %0b, model %0b", vif.irq, exp_irq));
      if (vif.tvalid !== exp_tvalid) begin
        fail($sformatf("m_axis_tvalid %0b, model %0b (model beat of vector %0d)", vif.tvalid,
                       exp_tvalid, exp_vector));
        return;
      end
      if (!exp_tvalid) return;
      if (vif.tdata !== exp_tdata)
        fail({diff_tdata(vif.tdata, exp_tdata), $sformatf(", beat of vector %0d", exp_vector)});
      if (vif.tuser[LANES+:TUSER_STATUS_W] !== exp_tuser[LANES+:TUSER_STATUS_W])
        fail($sformatf("tuser status %03b, model %03b, beat of vector %0d",
                       vif.tuser[LANES+:TUSER_STATUS_W], exp_tuser[LANES+:TUSER_STATUS_W],
                       exp_vector));
      if (vif.tuser[LANES-1:0] !== exp_tuser[LANES-1:0])
        fail($sformatf("tuser flags differ from the model, beat of vector %0d", exp_vector));
      if (sink.accepted) begin
        beats_compared++;
        if (last_beat_vector >= 0 && exp_vector <= last_beat_vector)
          fail($sformatf("model beat order: vector %0d after %0d", exp_vector,
                         last_beat_vector));
        last_beat_vector = exp_vector;
      end
    endfunction

    function string diff_tdata(bit [TDATA_W-1:0] seen, bit [TDATA_W-1:0] expected);
      int count = 0;
      int first = 0;
      for (int p = LANES - 1; p >= 0; p--)
        if (seen[2*p+:2] != expected[2*p+:2]) begin
          count++;
          first = p;
        end
      return $sformatf("tdata differs in %0d symbols, first at %0d (%0d, model %0d)", count, first,
                       seen[2*first+:2], expected[2*first+:2]);
    endfunction

    // -------------------------------------------------------------------------
    // Observation points
    // -------------------------------------------------------------------------
    function void compare_points();
      bit [Y_BITS-1:0]    y;
      bit [SYM_BITS-1:0]  sym;
      bit [LANES-1:0]     rel;
      int                 mlse;
      bit                 valid;
      longint             vector;

      valid = 1'(tb_bt_ffe(vector, y));
      if (vif.ffe_valid !== valid)
        fail($sformatf("ffe_out.valid %0b, model %0b", vif.ffe_valid, valid));
      else if (valid) begin
        vectors_ffe++;
        if (vif.ffe_y !== y) fail(diff_y("ffe_out.y", vector, vif.ffe_y, y));
      end

      valid = 1'(tb_bt_early(vector, y, sym, rel));
      if (vif.early_valid !== valid)
        fail($sformatf("early_tap.valid %0b, model %0b", vif.early_valid, valid));
      else if (valid) begin
        vectors_early++;
        if (vif.early_y !== y) fail(diff_y("early_tap.y", vector, vif.early_y, y));
        if (vif.early_sym !== sym)
          fail($sformatf("early_tap.sym differs from the model, vector %0d", vector));
        if (vif.early_rel !== rel)
          fail($sformatf("early_tap.rel differs from the model, vector %0d", vector));
      end

      valid = 1'(tb_bt_mlse(vector, sym, rel));
      if (vif.mlse_valid !== valid)
        fail($sformatf("mlse_out.valid %0b, model %0b", vif.mlse_valid, valid));
      else if (valid) begin
        vectors_mlse++;
        if (vif.mlse_sym !== sym)
          fail({diff_sym("mlse_out.sym", vif.mlse_sym, sym), $sformatf(", vector %0d", vector)});
        if (vif.mlse_rel !== rel)
          fail($sformatf("mlse_out.rel differs from the model, vector %0d", vector));
      end

      valid = 1'(tb_bt_late(vector, mlse, y, sym, rel));
      if (vif.late_valid !== valid)
        fail($sformatf("late_tap.valid %0b, model %0b", vif.late_valid, valid));
      else if (valid) begin
        vectors_late++;
        if (vif.late_mlse !== 1'(mlse))
          fail($sformatf("late_tap.mlse differs from the model, vector %0d", vector));
        if (vif.late_y !== y) fail(diff_y("late_tap.y", vector, vif.late_y, y));
        if (vif.late_sym !== sym)
          fail({diff_sym("late_tap.sym", vif.late_sym, sym), $sformatf(", vector %0d", vector)});
        if (vif.late_rel !== rel)
          fail($sformatf("late_tap.rel differs from the model, vector %0d", vector));
      end
    endfunction

    function string diff_sym(string name, bit [SYM_BITS-1:0] seen, bit [SYM_BITS-1:0] expected);
      int count = 0;
      int first = 0;
      for (int p = LANES - 1; p >= 0; p--)
        if (seen[2*p+:2] != expected[2*p+:2]) begin
          count++;
          first = p;
        end
      return $sformatf("%s differs in %0d symbols, first at %0d (%0d, model %0d)", name, count,
                       first, seen[2*first+:2], expected[2*first+:2]);
    endfunction

    function string diff_y(string name, longint vector, bit [Y_BITS-1:0] seen,
                           bit [Y_BITS-1:0] expected);
      for (int p = 0; p < LANES; p++)
        if (seen[Y_W*p+:Y_W] != expected[Y_W*p+:Y_W])
          return $sformatf("%s[%0d] = %0d, model %0d, vector %0d", name, p,
                           $signed(seen[Y_W*p+:Y_W]), $signed(expected[Y_W*p+:Y_W]), vector);
      return {name, " differs"};
    endfunction

    // -------------------------------------------------------------------------
    // Decoded bits against the channel's source bits
    // -------------------------------------------------------------------------
    // Symbol p of the beat of vector v was sampled as channel symbol
    // chan_vector(v)*LANES + p, which carries the transmitted symbol of that
    // index plus the channel's symbol offset. The first clean beat fixes the
    // remaining delta (FFE cursor design and pulse peak) by a small search.
    function void check_beat(tb_axis_sink sink);
      longint vector;
      longint first;
      int     errors;
      int     best;
      int     best_errors;

      if (!check_data || !sink.accepted || !vif.tvalid) return;
      vector = exp_vector;
      if (vector < 0 || !adc.chan_vector.exists(vector)) begin
        data_skipped++;
        return;
      end
      first = adc.chan_vector[vector] * LANES + adc.symbol_offset[vector];
      if (data_centred && data_aligned)
        first = adc.chan_vector[vector] * LANES + longint'($floor(adc.symbol_phase[vector] -
                                                                 data_centre + 0.5));

      if (!data_aligned) begin
        best        = 0;
        best_errors = 1 << 30;
        for (int delta = -8; delta <= 8; delta++) begin
          errors = tb_chan_bit_errors(first + delta, vif.tdata);
          if (errors >= 0 && errors < best_errors) begin
            best_errors = errors;
            best        = delta;
          end
        end
        if (best_errors > TDATA_W / 16) begin
          data_skipped++;
          return;
        end
        data_delta   = best;
        data_aligned = 1;
        data_centre  = adc.symbol_phase[vector] - real'(adc.symbol_offset[vector]);
        tb_log::info($sformatf("decoded data aligned at vector %0d, symbol delta %0d", vector,
                               best));
      end

      errors = tb_chan_bit_errors(first + data_delta, vif.tdata);
      if (errors < 0) begin
        data_skipped++;
        return;
      end
      data_beats++;
      data_bits += TDATA_W;
      data_errors += errors;
    endfunction

    function real ber();
      return data_bits ? real'(data_errors) / real'(data_bits) : 0.0;
    endfunction

    function void restart_data();
      check_data   = 0;
      data_aligned = 0;
      data_beats   = 0;
      data_bits    = 0;
      data_errors  = 0;
      data_skipped = 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Beat identity from the transmitted data
  // ---------------------------------------------------------------------------
  // On a noiseless channel every beat matches exactly one transmitted vector,
  // which gives each beat's vector number without the model. The tracker
  // checks order, holes, the gap bit and the latency from that.
  class tb_beat_tracker;
    tb_adc_driver  adc;
    bit            enabled;
    bit            aligned;
    int            delta;
    longint        last_vector;
    longint        beats;
    longint        holes;
    longint        hole_events;
    longint        gaps_seen;
    longint        latency_min;
    longint        latency_max;
    longint        last_latency;
    longint        search = 400;

    function new(tb_adc_driver adc);
      this.adc = adc;
      reset_figures();
    endfunction

    function void reset_figures();
      latency_min = 1 << 30;
      latency_max = -1;
    endfunction

    function bit vector_matches(longint vector, int delta, bit [TDATA_W-1:0] data);
      if (!adc.chan_vector.exists(vector)) return 0;
      return tb_chan_bit_errors(adc.chan_vector[vector] * LANES + adc.symbol_offset[vector] + delta,
                                data) == 0;
    endfunction

    // A beat carries the gap bit exactly when vectors are missing before it,
    // and the first beat tracked always does.
    function void on_beat(tb_beat_t beat);
      longint found = -1;
      bit     gap;
      bit     expect_gap;
      if (!enabled) return;
      gap = beat.tuser[LANES+TUSER_GAP];

      if (!aligned) begin
        for (longint v = beat.cycle - 1; v >= beat.cycle - search && found < 0; v--)
          for (int d = -4; d <= 4 && found < 0; d++)
            if (vector_matches(v, d, beat.tdata)) begin
              found = v;
              delta = d;
            end
        if (found < 0) begin
          tb_log::error("tracker: first beat matches no transmitted vector");
          return;
        end
        aligned    = 1;
        expect_gap = 1;
      end else begin
        for (longint v = last_vector + 1; v < beat.cycle && found < 0; v++)
          if (vector_matches(v, delta, beat.tdata)) found = v;
        if (found < 0) begin
          tb_log::error($sformatf("tracker: beat matches no vector after %0d", last_vector));
          return;
        end
        expect_gap = found != last_vector + 1;
        if (expect_gap) begin
          holes += found - last_vector - 1;
          hole_events++;
        end
      end

      if (gap !== expect_gap)
        tb_log::error($sformatf("tracker: beat of vector %0d has gap %0b, expected %0b", found,
                                gap, expect_gap));
      if (gap) gaps_seen++;
      last_vector  = found;
      last_latency = beat.cycle - found;
      if (last_latency < latency_min) latency_min = last_latency;
      if (last_latency > latency_max) latency_max = last_latency;
      beats++;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  class tb_env;
    lane_vif_t       vif;
    tb_apb_master    apb;
    tb_adc_driver    adc;
    tb_axis_sink     sink;
    tb_scoreboard    sb;
    tb_watchdog      dog;
    tb_beat_tracker  tracker;

    bit              rst_n;
    bit              presetn;
    longint          cycle;

    // Flow watch: tvalid in every cycle with tready high
    bit              watch_flow;
    longint          flow_cycles;
    longint          flow_beats;

    // Per-cycle records for directed checks
    bit              record;
    bit [PI_W-1:0]   pi_history[longint];
    bit [Y_BITS-1:0] early_y[longint];
    bit [SYM_BITS-1:0] early_sym[longint];
    bit [SYM_BITS-1:0] mlse_sym[longint];
    bit [SYM_BITS-1:0] late_sym[longint];
    bit [Y_BITS-1:0] late_y[longint];
    bit [ADC_W-1:0]  adc_in[longint];
    int              level_used[longint];
    bit              tvalid_history[longint];

    // Accepted beats with the model's vector number
    bit              collect;
    tb_beat_t        beats[$];
    longint          beat_vectors[$];

    // Level estimator position used by the next valid late-tap vector
    int              level_position = LEVEL_FIRST;

    // pi_code steps while clock recovery runs
    bit              watch_pi;
    int              pi_max_step;
    int              pi_last = -1;
    int              pi_largest;
    longint          pi_steps;
    longint          pi_wraps;
    longint          pi_violations;

    function new(lane_vif_t vif, longint limit);
      this.vif = vif;
      apb      = new(vif);
      adc      = new(vif);
      sink     = new(vif);
      sb       = new(vif, adc);
      dog      = new(vif, limit);
      tracker  = new(adc);
      init_ports();
    endfunction

    // Ports are driven from time 0, so the first clock edge sees both resets
    function void init_ports();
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
    endfunction

    // -------------------------------------------------------------------------
    // One lane cycle
    // -------------------------------------------------------------------------
    // Inputs change at the falling edge and outputs are read a quarter cycle
    // later, so combinational APB read data has settled and the rising edge
    // still sees the same values.
    // Reset edges and model status changes go to the log, so a failure can
    // be placed against them
    bit              trace;
    bit              last_rst_n;
    bit              last_presetn;
    int              last_los = -1;

    function void trace_cycle();
      if (rst_n != last_rst_n)
        tb_log::info($sformatf("rst_n %s in this cycle", rst_n ? "high" : "low"));
      if (presetn != last_presetn)
        tb_log::info($sformatf("presetn %s in this cycle", presetn ? "high" : "low"));
      last_rst_n   = rst_n;
      last_presetn = presetn;
      if (trace && (rst_n != vif.rst_n || presetn != vif.presetn || !presetn || !rst_n))
        tb_log::info($sformatf("previous cycle: pi_code %0d (model %0d), irq %0b (model %0d), tvalid %0b (model %0b)",
                               vif.pi_code, sb.exp_pi_code, vif.irq, sb.exp_irq, vif.tvalid,
                               sb.exp_tvalid));
      if (trace && tb_bt_los() != last_los) begin
        tb_log::info($sformatf("model LOS %0d", tb_bt_los()));
        last_los = tb_bt_los();
      end
    endfunction

    task step();
      @(negedge vif.clk);
      tb_log::cycle = cycle;
      trace_cycle();
      vif.rst_n   <= rst_n;
      vif.presetn <= presetn;
      if (!presetn) adc.phase_valid = 1;
      apb.drive();
      adc.drive(cycle);
      sink.drive();
      #0.5;

      apb.sample(cycle);
      sink.sample(cycle);
      sb.evaluate(rst_n, presetn, adc.vector, sink);
      if (sink.accepted) tracker.on_beat(sink.last);
      if (watch_pi) check_pi_step();
      if (watch_flow) begin
        flow_cycles++;
        if (sink.accepted) flow_beats++;
        if (!vif.tvalid) tb_log::error("bubble: m_axis_tvalid low while the stream runs");
      end
      if (record) begin
        pi_history[cycle]     = vif.pi_code;
        tvalid_history[cycle] = vif.tvalid;
        if (vif.early_valid) begin
          early_y[cycle]   = vif.early_y;
          early_sym[cycle] = vif.early_sym;
        end
        if (vif.mlse_valid) mlse_sym[cycle] = vif.mlse_sym;
        if (vif.late_valid) begin
          late_sym[cycle] = vif.late_sym;
          late_y[cycle]   = vif.late_y;
        end
        adc_in[cycle]     = adc.vector;
        level_used[cycle] = level_position;
      end
      if (collect && sink.accepted && sb.exp_vector >= 0) begin
        beats.push_back(sink.last);
        beat_vectors.push_back(sb.exp_vector);
      end
      if (!rst_n) level_position = LEVEL_FIRST;
      else if (vif.late_valid)
        level_position = level_position == LANES - 1 ? LEVEL_FIRST : level_position + 1;
      apb.advance();
      cycle++;
    endtask

    task run(longint cycles);
      repeat (cycles) step();
    endtask

    // A step is read modulo 128 as -64 to 63, so a UI wrap is an ordinary
    // step and is counted as a wrap when the raw codes jump by more than 64
    function void check_pi_step();
      int code = int'(vif.pi_code);
      int step_size;
      if (pi_last >= 0 && code != pi_last) begin
        step_size = (code - pi_last) & 127;
        if (step_size >= 64) step_size -= 128;
        if (step_size < 0) step_size = -step_size;
        if (step_size > pi_largest) pi_largest = step_size;
        if (code - pi_last > 64 || pi_last - code > 64) pi_wraps++;
        pi_steps++;
        if (step_size > pi_max_step) begin
          pi_violations++;
          tb_log::error($sformatf("pi_code stepped from %0d to %0d, more than MAX_STEP %0d",
                                  pi_last, code, pi_max_step));
        end
      end
      pi_last = code;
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

    // Write and check PSLVERR against the rule the test states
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
