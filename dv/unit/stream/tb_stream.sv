// =============================================================================
// tb_stream.sv : output stream against a queue model
// =============================================================================

module tb_stream #(
    parameter int LANES = 32
);

  import dm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes and limits
  // ---------------------------------------------------------------------------
  localparam int DATA_W = SYM_W * LANES;
  localparam int USER_W = LANES + TUSER_STATUS_W;
  localparam int CAPACITY = OUT_FIFO_DEPTH + 1;
  localparam int TAG_W = 32;
  localparam int USER_LOCK = LANES + TUSER_LOCK;
  localparam int USER_PATH = LANES + TUSER_PATH;
  localparam int USER_GAP = LANES + TUSER_GAP;
  localparam int SOAK_CYCLES = 40_000;
  localparam int MAX_CYCLES = 100_000;
  localparam int WAIT_LIMIT = 500;

  // Counter limit, preload and drops driven up to and past it
  localparam longint COUNT_MAX = (64'd1 << COUNT_W) - 1;
  localparam int DROPS_HEADROOM = 3;
  localparam int DROPS_PAST = 4;
  localparam logic [COUNT_W-1:0] DROPS_PRELOAD = COUNT_W'(COUNT_MAX - DROPS_HEADROOM);

  typedef enum int {
    READY_HIGH,
    READY_LOW,
    READY_RANDOM,
    READY_CONTRACT
  } ready_e;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [USER_W-1:0] user;
    int unsigned       tag;
    bit                timed;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic              clk;
  logic              rst_n;
  logic              m_axis_tvalid;
  logic              m_axis_tready;
  logic [DATA_W-1:0] m_axis_tdata;
  logic [USER_W-1:0] m_axis_tuser;

  dm_beat_if #(.LANES(LANES)) beat ();
  dm_csr_if csr ();

  dm_stream_out #(
      .LANES(LANES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat         (beat),
      .csr          (csr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------
  longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[63:32];
  endfunction

  function automatic bit chance(input int percent);
    return (rand32() % 100) < percent;
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'(rand32() % (high - low + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus knobs
  // ---------------------------------------------------------------------------
  string                     phase = "reset";
  bit                        knob_rst_n = 1'b0;
  bit                        knob_lane_en = 1'b0;
  bit                        knob_out_en = 1'b0;
  bit                        knob_locked = 1'b0;
  bit                        clear_once = 1'b0;
  bit                        clear_on_drop = 1'b0;
  int                        clear_percent = 0;
  int                        valid_low_percent = 0;
  ready_e                    ready_mode = READY_HIGH;
  int                        ready_low_percent = 0;
  int                        stall_budget = OUT_FIFO_DEPTH;

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  entry_t                    fifo_model                    [$];
  int unsigned               cycle = 0;
  bit                        armed = 1'b0;
  int                        reset_run = 0;
  bit                        writing = 1'b0;
  bit                        gap_pending = 1'b1;
  bit                        period_clean = 1'b0;
  int                        period_stalls = 0;
  int                        latency_stalls = 0;
  logic        [COUNT_W-1:0] drops_model = '0;
  longint                    drops_total = 0;
  longint                    drops_total_prev = 0;
  longint                    pulses_seen = 0;
  bit                        pulse_lag0_ok = 1'b1;
  bit                        pulse_lag1_ok = 1'b1;
  bit                        delivered_any = 1'b0;
  int unsigned               last_tag = 0;

  bit                        prev_rst = 1'b1;
  bit                        prev_writing = 1'b0;
  logic                      prev_tvalid = 1'b0;
  logic                      prev_tready = 1'b0;
  logic        [ DATA_W-1:0] prev_tdata = '0;
  logic        [ USER_W-1:0] prev_tuser = '0;

  // Sampled inputs of the current cycle
  bit                        s_rst;
  bit                        s_lane_en;
  bit                        s_out_en;
  bit                        s_en;
  bit                        s_locked;
  bit                        s_clear;
  bit                        s_ready;
  bit                        s_valid;
  bit                        s_mlse;
  logic        [ DATA_W-1:0] s_data;
  logic        [  LANES-1:0] s_rel;

  // Coverage counts
  int                        cov_starts = 0;
  int                        cov_drops = 0;
  int                        cov_clear_on_drop = 0;
  int                        cov_gap_after_drop = 0;
  int                        cov_reset_one = 0;
  int                        cov_reset_full = 0;
  int                        cov_reset_ready = 0;
  int                        cov_reset_head_shown = 0;
  int                        cov_first_after_reset = 0;
  int                        cov_restart_wait = 0;
  int                        cov_drain_stall = 0;
  int                        cov_unlocked = 0;
  int                        cov_timed = 0;
  int                        cov_contract_full = 0;
  int                        cov_delivered = 0;

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------
  function automatic string stimulus_text();
    return $sformatf(
        "rst_n %0b lane_en %0b out_en %0b locked %0b drop_clear %0b tready %0b beat.valid %0b tag %0d",
        !s_rst,
        s_lane_en,
        s_out_en,
        s_locked,
        s_clear,
        s_ready,
        s_valid,
        s_data[TAG_W-1:0]
    );
  endfunction

  function automatic string beat_text(input logic [TAG_W-1:0] tag, input logic [USER_W-1:0] user);
    return $sformatf(
        "tag %0d gap %0b mlse %0b lock %0b flags %h",
        tag,
        user[USER_GAP],
        user[USER_PATH],
        user[USER_LOCK],
        user[LANES-1:0]
    );
  endfunction

  task automatic fail(input string what, input string expected, input string seen);
    $display("TEST FAILED");
    $fatal(1,
           "cycle %0d phase %s: %s\n  stimulus: %s, occupancy %0d\n  expected: %s\n  seen:     %s",
           cycle, phase, what, stimulus_text(), fifo_model.size(), expected, seen);
  endtask

  // ---------------------------------------------------------------------------
  // Write enable rule
  // ---------------------------------------------------------------------------
  // Writing is active in a cycle with both enables set, and it starts only in a
  // cycle that begins with the FIFO empty. A reset cycle writes nothing.
  function automatic bit writing_rule(input bit in_reset, input bit enabled, input bit was_writing,
                                      input int count);
    return !in_reset && enabled && (was_writing || count == 0);
  endfunction

  // ---------------------------------------------------------------------------
  // Model and checks, one call per cycle at the falling edge
  // ---------------------------------------------------------------------------
  task automatic sample_inputs();
    s_rst     = (rst_n !== 1'b1);
    s_lane_en = (csr.lane_en === 1'b1);
    s_out_en  = (csr.out_en === 1'b1);
    s_en      = s_lane_en && s_out_en;
    s_locked  = (csr.locked === 1'b1);
    s_clear   = (csr.drop_clear === 1'b1);
    s_ready   = (m_axis_tready === 1'b1);
    s_valid   = (beat.valid === 1'b1);
    s_mlse    = beat.mlse;
    s_data    = beat.data;
    s_rel     = beat.rel;
  endtask

  task automatic arm_model();
    fifo_model.delete();
    armed        = 1'b1;
    writing      = 1'b0;
    gap_pending  = 1'b1;
    period_clean = 1'b0;
    drops_model  = '0;
    prev_rst     = 1'b1;
    prev_writing = 1'b0;
    prev_tvalid  = 1'b0;
    prev_tready  = 1'b0;
  endtask

  task automatic check_port(input bit first_reset, input int count);
    entry_t head;

    // The first cycle of rst_n may still show the state from before it, or the
    // cleared state if the design gates its outputs with rst_n. Both are accepted.
    if (!(first_reset && m_axis_tvalid === 1'b0) && m_axis_tvalid !== (count != 0))
      fail("m_axis_tvalid", $sformatf("%0b", count != 0), $sformatf("%0b", m_axis_tvalid));

    if (m_axis_tvalid === 1'b1 && count != 0) begin
      head = fifo_model[0];
      if (m_axis_tuser !== head.user || m_axis_tdata[TAG_W-1:0] !== head.data[TAG_W-1:0])
        fail("head beat", beat_text(head.data[TAG_W-1:0], head.user), beat_text(
             m_axis_tdata[TAG_W-1:0], m_axis_tuser));
      if (m_axis_tdata !== head.data)
        fail("head beat data", $sformatf("%h", head.data), $sformatf("%h", m_axis_tdata));
      if (first_reset) cov_reset_head_shown++;
    end

    if (!(first_reset && csr.out_occupancy === '0) && csr.out_occupancy !== OUT_OCC_W'(count))
      fail("out_occupancy", $sformatf("%0d", count), $sformatf("%0d", csr.out_occupancy));

    if (!(first_reset && csr.out_drops === '0) && csr.out_drops !== drops_model)
      fail("out_drops", $sformatf("%0d", drops_model), $sformatf("%0d", csr.out_drops));

    // Handshake rule, independent of the model
    if (prev_tvalid === 1'b1 && prev_tready !== 1'b1 && !prev_rst && !s_rst) begin
      if (m_axis_tvalid !== 1'b1)
        fail("tvalid withdrawn before a handshake", "1", $sformatf("%0b", m_axis_tvalid));
      if (m_axis_tdata !== prev_tdata || m_axis_tuser !== prev_tuser)
        fail("payload changed while stalled", beat_text(prev_tdata[TAG_W-1:0], prev_tuser),
             beat_text(m_axis_tdata[TAG_W-1:0], m_axis_tuser));
    end
  endtask

  task automatic check_delivery();
    int unsigned tag;

    tag = m_axis_tdata[TAG_W-1:0];
    if (delivered_any && tag <= last_tag)
      fail("delivery order", $sformatf("tag above %0d", last_tag), $sformatf("tag %0d", tag));
    delivered_any = 1'b1;
    last_tag      = tag;
    cov_delivered++;

    if (fifo_model[0].timed) begin
      if (cycle - tag != 1 + latency_stalls)
        fail("latency", $sformatf("%0d cycles (1 + %0d stalls)", 1 + latency_stalls, latency_stalls
             ), $sformatf("%0d cycles", cycle - tag));
      cov_timed++;
    end
  endtask

  task automatic model_cycle();
    bit     first_reset;
    bit     start;
    bit     pop;
    bit     stall;
    bit     push;
    bit     drop;
    int     count;
    entry_t incoming;

    sample_inputs();

    // Wait for two reset cycles before trusting any output
    if (!armed) begin
      reset_run = s_rst ? reset_run + 1 : 0;
      if (reset_run >= 2) arm_model();
      cycle++;
      return;
    end

    if (s_valid && s_data[TAG_W-1:0] != cycle)
      fail("testbench tag", $sformatf("%0d", cycle), $sformatf("%0d", s_data[TAG_W-1:0]));

    count       = fifo_model.size();
    first_reset = s_rst && !prev_rst;
    if (prev_rst && !s_rst && s_en && s_valid) cov_first_after_reset++;

    // Writing state of this cycle
    writing = writing_rule(s_rst, s_en, prev_writing, count);
    if (first_reset) begin
      if (csr.out_active !== 1'b0 && csr.out_active !== writing_rule(
              1'b0, s_en, prev_writing, count
          ))
        fail("out_active in the first reset cycle", "0, or the state before the reset", $sformatf(
             "%b", csr.out_active));
    end else if (csr.out_active !== writing) begin
      fail("out_active", $sformatf("%0b", writing), $sformatf("%b", csr.out_active));
    end

    check_port(first_reset, count);

    drops_total_prev = drops_total;

    // Reset
    if (s_rst) begin
      if (first_reset) begin
        if (count == 1) cov_reset_one++;
        if (count == CAPACITY) cov_reset_full++;
        if (count != 0 && s_ready) cov_reset_ready++;
      end
      fifo_model.delete();
      drops_model  = '0;
      gap_pending  = 1'b1;
      period_clean = 1'b0;
      writing      = 1'b0;
    end else begin
      start = writing && (prev_rst || !prev_writing);
      pop   = (count != 0) && s_ready;
      stall = (count != 0) && !s_ready;
      push  = 1'b0;
      drop  = 1'b0;

      // Period bookkeeping
      if (start) begin
        if (count != 0) fail("model: start with a full FIFO", "0 beats", $sformatf("%0d", count));
        period_stalls  = 0;
        latency_stalls = 0;
        period_clean   = 1'b1;
        cov_starts++;
      end
      if (!writing) gap_pending = 1'b1;
      if (writing && !s_valid) period_clean = 1'b0;
      if (writing && stall) period_stalls++;
      if (writing && stall && period_stalls == OUT_FIFO_DEPTH && count == OUT_FIFO_DEPTH)
        cov_contract_full++;

      // Write or drop
      if (writing && s_valid) begin
        if (count == CAPACITY && !pop) drop = 1'b1;
        else push = 1'b1;
      end

      if (drop) begin
        if (period_stalls <= OUT_FIFO_DEPTH)
          fail("model: drop inside the sink contract", "no drop", $sformatf(
               "drop after %0d stalls", period_stalls));
        if (drops_model != '1) drops_model = drops_model + 1'b1;
        drops_total++;
        gap_pending  = 1'b1;
        period_clean = 1'b0;
        cov_drops++;
        if (s_clear) cov_clear_on_drop++;
      end

      if (push) begin
        incoming.data  = s_data;
        incoming.user  = {gap_pending, s_mlse, s_locked, s_locked ? s_rel : LANES'(0)};
        incoming.tag   = cycle;
        incoming.timed = period_clean;
        if (gap_pending && drops_total > 0 && !start) cov_gap_after_drop++;
        if (!s_locked) cov_unlocked++;
        gap_pending = 1'b0;
      end

      // Handshake
      if (pop) begin
        check_delivery();
        void'(fifo_model.pop_front());
      end
      if (stall) latency_stalls++;
      if (stall && !writing) cov_drain_stall++;
      if (push) fifo_model.push_back(incoming);

      // Counter clear wins over a same-cycle drop
      if (s_clear) drops_model = '0;

      if (!writing && s_en && count != 0) cov_restart_wait++;
    end

    // Drop pulse, in the cycle of the drop or the next one
    pulses_seen += (csr.out_drop === 1'b1) ? 1 : 0;
    if (csr.out_drop !== 1'b0 && csr.out_drop !== 1'b1)
      fail("out_drop", "0 or 1", $sformatf("%b", csr.out_drop));
    if (pulses_seen != drops_total) pulse_lag0_ok = 1'b0;
    if (pulses_seen != drops_total_prev) pulse_lag1_ok = 1'b0;
    if (!pulse_lag0_ok && !pulse_lag1_ok)
      fail("out_drop pulse count", $sformatf(
           "%0d drops (this cycle) or %0d (last cycle)", drops_total, drops_total_prev), $sformatf(
           "%0d pulses", pulses_seen));

    // State for the next cycle
    prev_rst     = s_rst;
    prev_writing = writing;
    prev_tvalid  = m_axis_tvalid;
    prev_tready  = m_axis_tready;
    prev_tdata   = m_axis_tdata;
    prev_tuser   = m_axis_tuser;

    cycle++;
    if (cycle > MAX_CYCLES)
      fail("watchdog", $sformatf("end within %0d cycles", MAX_CYCLES), "hung");
  endtask

  always @(negedge clk) model_cycle();

  // ---------------------------------------------------------------------------
  // Driver, one call per cycle just after the rising edge
  // ---------------------------------------------------------------------------
  task automatic drive();
    logic [DATA_W-1:0] data;
    logic [ LANES-1:0] rel;
    logic [      31:0] word;
    bit                valid;
    bit                ready;
    bit                clear;
    bit                drop_ahead;

    for (int i = 0; i < DATA_W; i++) begin
      if (i % 32 == 0) word = rand32();
      data[i] = word[i%32];
    end
    for (int i = 0; i < LANES; i++) begin
      if (i % 32 == 0) word = rand32();
      rel[i] = word[i%32];
    end
    data[TAG_W-1:0] = cycle;
    valid = !chance(valid_low_percent);

    case (ready_mode)
      READY_HIGH:   ready = 1'b1;
      READY_LOW:    ready = 1'b0;
      READY_RANDOM: ready = !chance(ready_low_percent);
      default:      ready = !(chance(ready_low_percent) && period_stalls < stall_budget);
    endcase

    // Clear aimed at a predicted drop
    drop_ahead = armed && valid && !ready && fifo_model.size() == CAPACITY &&
        writing_rule(!knob_rst_n, knob_lane_en && knob_out_en, prev_writing, fifo_model.size());
    clear = clear_once || chance(clear_percent) || (clear_on_drop && drop_ahead);
    if (clear_on_drop && drop_ahead) clear_on_drop = 1'b0;
    clear_once     = 1'b0;

    rst_n          = knob_rst_n;
    csr.lane_en    = knob_lane_en;
    csr.out_en     = knob_out_en;
    csr.locked     = knob_locked;
    csr.drop_clear = clear;
    beat.valid     = valid;
    beat.mlse      = rand32() % 2 == 1;
    beat.data      = data;
    beat.rel       = rel;
    m_axis_tready  = ready;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      drive();
    end
  endtask

  task automatic run_until_empty();
    int waited = 0;
    while (fifo_model.size() != 0) begin
      run(1);
      waited++;
      if (waited > WAIT_LIMIT) fail("drain", "empty FIFO", "still holding beats");
    end
  endtask

  task automatic stream_steady(input int cycles);
    ready_mode = READY_HIGH;
    valid_low_percent = 0;
    knob_rst_n = 1'b1;
    knob_lane_en = 1'b1;
    knob_out_en = 1'b1;
    run(cycles);
  endtask

  task automatic restart_period();
    ready_mode  = READY_HIGH;
    knob_out_en = 1'b0;
    run(2);
    run_until_empty();
    stream_steady(10);
  endtask

  task automatic expect_drops(input longint mark, input longint added, input string what);
    if (drops_total - mark != added)
      fail(what, $sformatf("%0d drops", added), $sformatf("%0d drops", drops_total - mark));
  endtask

  task automatic require(input int count, input string what);
    if (count == 0) fail("coverage", what, "never reached");
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int     seed;
    longint mark;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = rng_state ^ longint'(seed);
    if (LANES < 16) $fatal(1, "LANES must be at least 16 to carry the tag");

    // Reset from random state
    ready_mode = READY_RANDOM;
    ready_low_percent = 50;
    drive();
    run(6);

    // Streaming with tready high
    phase = "basic";
    knob_locked = 1'b1;
    stream_steady(100);

    // Four stalls in one burst, then spread
    phase = "contract burst";
    mark = drops_total;
    ready_mode = READY_LOW;
    run(4);
    ready_mode = READY_HIGH;
    run(40);
    knob_out_en = 1'b0;
    run(3);
    run_until_empty();
    knob_out_en = 1'b1;
    run(20);
    for (int i = 0; i < OUT_FIFO_DEPTH; i++) begin
      ready_mode = READY_LOW;
      run(1);
      ready_mode = READY_HIGH;
      run(pick(1, 30));
    end
    expect_drops(mark, 0, "stalls inside the contract");

    // Random stalls inside the contract, new period now and then
    phase = "contract random";
    ready_mode = READY_CONTRACT;
    stall_budget = OUT_FIFO_DEPTH;
    for (int period = 0; period < 20; period++) begin
      ready_low_percent = pick(1, 40);
      run(pick(50, 300));
      knob_out_en = 1'b0;
      run(pick(1, 8));
      knob_out_en = 1'b1;
    end
    run(100);
    expect_drops(mark, 0, "random stalls inside the contract");

    // Past the contract
    phase = "overflow";
    restart_period();
    mark = drops_total;
    ready_mode = READY_LOW;
    run(OUT_FIFO_DEPTH + 6);
    ready_mode = READY_HIGH;
    run(20);
    expect_drops(mark, 6, "stalls past the contract");

    // Counter clear in the cycle of a drop, then alone
    phase = "drop clear";
    clear_once = 1'b1;
    run(1);
    run(20);
    if (drops_model != 0) fail("drop clear", "OUT_DROPS 0", $sformatf("%0d", drops_model));
    restart_period();
    mark = drops_total;
    clear_on_drop = 1'b1;
    ready_mode = READY_LOW;
    run(OUT_FIFO_DEPTH + 3);
    ready_mode = READY_HIGH;
    run(10);
    expect_drops(mark, 3, "drops around a clear");
    if (clear_on_drop) fail("drop clear", "clear placed on a drop", "no drop predicted");
    if (drops_model != 2)
      fail("clear in the cycle of a drop", "OUT_DROPS 2", $sformatf("%0d", drops_model));
    clear_once = 1'b1;
    run(5);

    // Counter loaded just below its limit, driven across it, then cleared
    phase = "drop saturation";
    restart_period();
    csr.out_drops = DROPS_PRELOAD;
    drops_model   = DROPS_PRELOAD;
    mark          = drops_total;
    ready_mode    = READY_LOW;
    run(OUT_FIFO_DEPTH + DROPS_HEADROOM + DROPS_PAST);
    ready_mode = READY_HIGH;
    run(10);
    expect_drops(mark, DROPS_HEADROOM + DROPS_PAST, "drops across the counter limit");
    if (drops_model != '1 || csr.out_drops !== '1)
      fail("OUT_DROPS at its limit", $sformatf("%0d", COUNT_MAX), $sformatf("%0d", csr.out_drops));
    clear_once = 1'b1;
    run(5);
    if (csr.out_drops !== '0) fail("clear after saturation", "0", $sformatf("%0d", csr.out_drops));
    restart_period();
    ready_mode = READY_LOW;
    run(OUT_FIFO_DEPTH + 2);
    ready_mode = READY_HIGH;
    run(10);
    if (csr.out_drops !== COUNT_W'(2))
      fail("count after a clear at the limit", "2", $sformatf("%0d", csr.out_drops));
    clear_once = 1'b1;
    run(5);

    // Disable with a full FIFO and tready low, enable again before the drain
    phase = "disable drain";
    restart_period();
    ready_mode = READY_LOW;
    run(OUT_FIFO_DEPTH);
    knob_out_en = 1'b0;
    run(10);
    knob_out_en = 1'b1;
    run(5);
    ready_mode = READY_RANDOM;
    ready_low_percent = 30;
    run(60);
    ready_mode = READY_LOW;
    run(OUT_FIFO_DEPTH - 1);
    knob_lane_en = 1'b0;
    run(6);
    knob_lane_en = 1'b1;
    ready_mode   = READY_RANDOM;
    run(60);

    // Enable cleared for one cycle
    stream_steady(20);
    knob_out_en = 1'b0;
    run(1);
    knob_out_en = 1'b1;
    run(20);
    ready_mode = READY_LOW;
    run(2);
    knob_lane_en = 1'b0;
    run(1);
    knob_lane_en = 1'b1;
    ready_mode   = READY_HIGH;
    run(20);

    // Lock status taken at write time
    phase = "lock";
    stream_steady(10);
    ready_mode = READY_LOW;
    run(3);
    knob_locked = 1'b0;
    run(1);
    ready_mode = READY_HIGH;
    run(10);
    ready_mode = READY_RANDOM;
    ready_low_percent = 20;
    for (int i = 0; i < 100; i++) begin
      knob_locked = chance(50);
      run(pick(1, 4));
    end
    knob_locked = 1'b1;

    // rst_n with the FIFO at one
    phase = "reset at one";
    restart_period();
    ready_mode = READY_LOW;
    knob_rst_n = 1'b0;
    run(1);
    knob_rst_n = 1'b1;
    ready_mode = READY_HIGH;
    run(20);
    knob_rst_n = 1'b0;
    run(3);
    knob_rst_n = 1'b1;
    run(20);

    // rst_n with the FIFO full
    phase = "reset at full";
    ready_mode = READY_LOW;
    run(OUT_FIFO_DEPTH);
    knob_rst_n = 1'b0;
    run(1);
    knob_rst_n = 1'b1;
    ready_mode = READY_HIGH;
    run(20);
    ready_mode = READY_LOW;
    run(OUT_FIFO_DEPTH + 2);
    knob_rst_n = 1'b0;
    ready_mode = READY_HIGH;
    run(2);
    knob_rst_n = 1'b1;
    run(20);
    ready_mode = READY_LOW;
    run(OUT_FIFO_DEPTH);
    knob_rst_n = 1'b0;
    ready_mode = READY_RANDOM;
    ready_low_percent = 50;
    run(4);
    knob_rst_n = 1'b1;
    ready_mode = READY_HIGH;
    run(20);

    // rst_n while draining, and with no beats after it
    phase = "reset while draining";
    ready_mode = READY_LOW;
    run(3);
    knob_out_en = 1'b0;
    run(2);
    knob_rst_n = 1'b0;
    run(1);
    knob_rst_n  = 1'b1;
    knob_out_en = 1'b1;
    ready_mode  = READY_HIGH;
    run(10);
    knob_rst_n = 1'b0;
    valid_low_percent = 100;
    run(2);
    knob_rst_n = 1'b1;
    run(8);
    valid_low_percent = 0;
    run(20);

    // Beats with holes
    phase = "valid holes";
    ready_mode = READY_RANDOM;
    ready_low_percent = 20;
    valid_low_percent = 20;
    run(1000);
    valid_low_percent = 0;

    // Random soak
    phase = "soak";
    for (int i = 0; i < SOAK_CYCLES; i++) begin
      if (i % 500 == 0) begin
        case (pick(
            0, 3
        ))
          0: ready_mode = READY_HIGH;
          1: ready_mode = READY_RANDOM;
          default: ready_mode = READY_CONTRACT;
        endcase
        ready_low_percent = pick(1, 80);
        valid_low_percent = chance(25) ? pick(1, 20) : 0;
        clear_percent = pick(0, 2);
      end
      if (chance(1) && chance(30)) knob_out_en = !knob_out_en;
      if (!knob_out_en && chance(5)) knob_out_en = 1'b1;
      if (chance(1) && chance(10)) knob_lane_en = 1'b0;
      if (!knob_lane_en && chance(10)) knob_lane_en = 1'b1;
      if (chance(1)) knob_locked = !knob_locked;
      if (!knob_rst_n) knob_rst_n = chance(40);
      else if (chance(1) && chance(4)) knob_rst_n = 1'b0;
      run(1);
    end

    // Final drain
    phase = "final";
    clear_percent = 0;
    valid_low_percent = 0;
    knob_rst_n = 1'b1;
    ready_mode = READY_HIGH;
    run(20);
    knob_out_en = 1'b0;
    run(2);
    run_until_empty();
    run(5);

    // Coverage
    require(cov_starts, "writing starts");
    require(cov_drops, "drop at a full FIFO");
    require(cov_clear_on_drop, "counter clear in the cycle of a drop");
    require(cov_gap_after_drop, "gap bit after a drop");
    require(cov_reset_one, "rst_n with the FIFO at one");
    require(cov_reset_full, "rst_n with the FIFO full");
    require(cov_reset_ready, "tready high in a reset cycle with beats held");
    require(cov_first_after_reset, "beat in the first cycle after rst_n");
    require(cov_restart_wait, "enable set while the FIFO drains");
    require(cov_drain_stall, "stall while draining");
    require(cov_unlocked, "beat written while unlocked");
    require(cov_timed, "latency checks");
    require(cov_contract_full, "FIFO full inside the contract");

    $display("LANES %0d seed %0d cycles %0d delivered %0d drops %0d starts %0d latency checks %0d",
             LANES, seed, cycle, cov_delivered, cov_drops, cov_starts, cov_timed);
    $display(
        "drop pulse in the cycle of the drop %0b, in the next cycle %0b, head shown in a reset cycle %0d",
        pulse_lag0_ok, pulse_lag1_ok, cov_reset_head_shown);
    $display("TEST PASSED");
    $finish;
  end

endmodule
