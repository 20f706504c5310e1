// =============================================================================
// dm_adapt.sv : sign-error LMS adaptation of FFE taps and target
// =============================================================================

module dm_adapt
  import dm_pkg::*;
#(
    parameter int LANES  = LANE_WIDTH_DEFAULT,
    parameter int STATES = MLSE_STATES
) (
    input logic                clk,
    input logic                rst_n,
          dm_sample_if.snk     samples,
          dm_decision_if.snk   late_tap,
          dm_coef_if.adapt     coef,
          dm_seq_if.unit       seq,
          dm_loop_csr_if.adapt loop_csr,
          dm_target_if.adapt   target
);

  // ---------------------------------------------------------------------------
  // Widths and timing
  // ---------------------------------------------------------------------------
  localparam int POSITION_W = $clog2(LANES);
  localparam int WINDOW_W = TAPS * SAMPLE_W;
  localparam int SLOTS = 64;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int HOLD_W = $clog2(ADAPT_HOLD);
  localparam int CYCLE_W = (1 << ADAPT_LOG2_W) - 1;
  localparam int INDEX_W = CURSOR_W + 1;

  // The window of vector v leaves its register in cycle v + 6 and is written
  // then. It is read in cycle v + 58 and registered for the update in v + 60.
  localparam int WRITE_AT = ADAPT_CAPTURE_AT + 1;
  localparam int READ_AT = ADAPT_UPDATE_AT - 2;
  localparam int READ_LAG = READ_AT - WRITE_AT;

  // The eight-state target reaches back two symbols, so p(v) starts at 2
  localparam int FIRST = (STATES == MLSE_WIDE_STATES) ? 2 : 1;
  localparam logic [POSITION_W-1:0] FIRST_POSITION = POSITION_W'(FIRST);
  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(LANES - 1);
  localparam logic [HOLD_W-1:0] HOLD_DONE = HOLD_W'(ADAPT_HOLD - 1);

  if (READ_LAG >= SLOTS) begin : g_slot_check
    $error("the window RAM is too shallow for the late tap delay");
  end

  // The RAM leaves a read of the window being written undefined
  if (READ_LAG < 1) begin : g_lag_check
    $error("the window RAM read meets its write");
  end

  adapt_cfg_t cfg;

  assign cfg = loop_csr.adapt_cfg;

  // ---------------------------------------------------------------------------
  // Running and reload hold
  // ---------------------------------------------------------------------------
  logic              running;
  logic [HOLD_W-1:0] since_reload_q;
  logic              quiet;
  logic              update;

  assign running = rst_n && (coef.owner == OWNER_ADAPT) && seq.adapt_allow && !cfg.freeze;

  // rst_n counts as a reload, so nothing moves before the hold has passed
  always_ff @(posedge clk) begin
    if (!rst_n || coef.reload) begin
      since_reload_q <= '0;
    end else if (since_reload_q != HOLD_DONE) begin
      since_reload_q <= since_reload_q + 1'b1;
    end
  end

  assign quiet  = !coef.reload && (since_reload_q == HOLD_DONE);
  assign update = running && late_tap.valid && quiet;

  // ---------------------------------------------------------------------------
  // Acquisition gear
  // ---------------------------------------------------------------------------
  localparam int GEAR_COUNT_W = ADAPT_GEAR_W + ADAPT_GEAR_UNIT;

  logic                    mode_q;
  logic [GEAR_COUNT_W-1:0] gear_count_d;
  logic [GEAR_COUNT_W-1:0] gear_count_q;
  logic                    gear;
  logic                    gear_next;
  logic [  ADAPT_MU_W-1:0] mu_fast;
  logic [  ADAPT_MU_W-1:0] mu_target_limited;
  logic [  ADAPT_MU_W-1:0] mu_target_fast;
  logic [  ADAPT_MU_W-1:0] mu_q;
  logic [  ADAPT_MU_W-1:0] mu_target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q <= 1'b0;
    end else begin
      mode_q <= seq.mlse_mode;
    end
  end

  // Loaded in the first cycle of MLSE mode under adaptation ownership only, so
  // a host-owned lane never holds the sequencer back
  always_comb begin
    if (!rst_n || !seq.mlse_mode) begin
      gear_count_d = '0;
    end else if (!mode_q && coef.owner == OWNER_ADAPT) begin
      gear_count_d = {cfg.gear_time, {ADAPT_GEAR_UNIT{1'b0}}};
    end else if (gear) begin
      gear_count_d = gear_count_q - 1'b1;
    end else begin
      gear_count_d = gear_count_q;
    end
  end

  always_ff @(posedge clk) begin
    gear_count_q <= gear_count_d;
  end

  // GEAR_TARGET comes off MU_TARGET as limited to 8, not off the field value
  assign mu_target_limited = (cfg.mu_target > ADAPT_MU_W'(ADAPT_TARGET_MAX)) ?
                             ADAPT_MU_W'(ADAPT_TARGET_MAX) : cfg.mu_target;

  assign gear           = gear_count_q != '0;
  assign gear_next      = gear_count_d != '0;
  assign mu_fast        = (cfg.mu > cfg.gear_mu) ? cfg.mu - cfg.gear_mu : '0;
  assign mu_target_fast = (mu_target_limited > cfg.gear_target) ?
                          mu_target_limited - cfg.gear_target : '0;
  assign mu_target      = gear ? mu_target_fast : cfg.mu_target;

  // The tap step is selected a cycle ahead from the next gear state to keep
  // the MU and GEAR_MU inputs off the accumulator adders. A write to either
  // field reaches the taps one cycle after the other ADAPT_CTRL fields.
  always_ff @(posedge clk) begin
    mu_q <= gear_next ? mu_fast : cfg.mu;
  end

  assign target.acquire = gear;

  // ---------------------------------------------------------------------------
  // Alpha dither
  // ---------------------------------------------------------------------------
  // After the gear, alpha moves toward the lower rate of unreliable MLSE
  // decisions, measured at alpha + DITHER_RAMP and alpha - DITHER_RAMP. The
  // offsets are ramped one alpha LSB per cycle, so the product candidates and
  // the pull of tap C + 1 follow every step.
  localparam int DITHER_TIMER_W = $clog2(DITHER_COUNT);
  localparam int DITHER_SUM_W = $clog2(DITHER_COUNT * DITHER_POSITIONS + 1);
  localparam int DITHER_POP_W = $clog2(DITHER_POSITIONS + 1);

  typedef enum logic [2:0] {
    DITHER_IDLE,
    DITHER_FIRST,
    DITHER_SETTLE_HIGH,
    DITHER_COUNT_HIGH,
    DITHER_RAMP_DOWN,
    DITHER_SETTLE_LOW,
    DITHER_COUNT_LOW,
    DITHER_RAMP_UP
  } dither_phase_e;

  logic                                dithering;
  logic                                dither_mode;
  dither_phase_e                       dither_phase_q;
  dither_phase_e                       dither_next;
  logic          [DITHER_TIMER_W-1:0]  dither_timer_q;
  logic          [DITHER_TIMER_W-1:0]  dither_last;
  logic          [DITHER_POSITIONS-1:0] low_margin_q;
  logic          [DITHER_POP_W-1:0]    low_margin;
  logic          [DITHER_SUM_W-1:0]    count_high_q;
  logic          [DITHER_SUM_W-1:0]    count_low_q;
  logic                                dither_rise;
  logic                                dither_fall;
  logic                                dither_ramp;

  assign dither_mode = cfg.dither && !gear;
  assign dithering   = running && seq.mlse_mode && mode_q && cfg.alpha_en && dither_mode;

  always_comb begin
    case (dither_phase_q)
      DITHER_FIRST:                         dither_last = DITHER_TIMER_W'(DITHER_RAMP - 1);
      DITHER_SETTLE_HIGH, DITHER_SETTLE_LOW: dither_last = DITHER_TIMER_W'(DITHER_SETTLE - 1);
      DITHER_COUNT_HIGH, DITHER_COUNT_LOW:   dither_last = DITHER_TIMER_W'(DITHER_COUNT - 1);
      DITHER_RAMP_DOWN, DITHER_RAMP_UP:      dither_last = DITHER_TIMER_W'(2 * DITHER_RAMP - 1);
      default:                               dither_last = '0;
    endcase
  end

  // The decision is taken in the last cycle of the low count, which ends
  // with the offset at its low side
  always_comb begin
    case (dither_phase_q)
      DITHER_IDLE:        dither_next = DITHER_FIRST;
      DITHER_FIRST:       dither_next = DITHER_SETTLE_HIGH;
      DITHER_SETTLE_HIGH: dither_next = DITHER_COUNT_HIGH;
      DITHER_COUNT_HIGH:  dither_next = DITHER_RAMP_DOWN;
      DITHER_RAMP_DOWN:   dither_next = DITHER_SETTLE_LOW;
      DITHER_SETTLE_LOW:  dither_next = DITHER_COUNT_LOW;
      DITHER_COUNT_LOW:   dither_next = DITHER_RAMP_UP;
      default:            dither_next = DITHER_SETTLE_HIGH;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !dithering) begin
      dither_phase_q <= DITHER_IDLE;
      dither_timer_q <= '0;
    end else if (dither_timer_q == dither_last) begin
      dither_phase_q <= dither_next;
      dither_timer_q <= '0;
    end else begin
      dither_timer_q <= dither_timer_q + 1'b1;
    end
  end

  // Low-margin flags of the late tap, registered ahead of the popcount
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_margin_q <= '0;
    end else begin
      for (int p = 0; p < DITHER_POSITIONS; p++) begin
        low_margin_q[p] <= late_tap.valid && late_tap.mlse && !late_tap.rel[p];
      end
    end
  end

  always_comb begin
    low_margin = '0;
    for (int p = 0; p < DITHER_POSITIONS; p++) begin
      low_margin += DITHER_POP_W'(low_margin_q[p]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_high_q <= '0;
      count_low_q  <= '0;
    end else if (dithering) begin
      if (dither_phase_q == DITHER_SETTLE_HIGH) begin
        count_high_q <= '0;
      end else if (dither_phase_q == DITHER_COUNT_HIGH) begin
        count_high_q <= count_high_q + DITHER_SUM_W'(low_margin);
      end
      if (dither_phase_q == DITHER_SETTLE_LOW) begin
        count_low_q <= '0;
      end else if (dither_phase_q == DITHER_COUNT_LOW) begin
        count_low_q <= count_low_q + DITHER_SUM_W'(low_margin);
      end
    end
  end

  // The move is one step of MU_TARGET, taken at the end of the low count
  always_comb begin
    dither_rise = 1'b0;
    dither_fall = 1'b0;
    dither_ramp = 1'b0;
    if (dithering) begin
      case (dither_phase_q)
        DITHER_FIRST, DITHER_RAMP_UP: begin
          dither_rise = 1'b1;
          dither_ramp = 1'b1;
        end
        DITHER_RAMP_DOWN: begin
          dither_fall = 1'b1;
          dither_ramp = 1'b1;
        end
        DITHER_COUNT_LOW: begin
          if (dither_timer_q == dither_last) begin
            dither_rise = count_high_q < count_low_q;
            dither_fall = count_low_q < count_high_q;
          end
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Dither turn
  // ---------------------------------------------------------------------------
  // In the eight-state build the rounds alternate between AA and BA, starting
  // with AA. The second half of the ramp up lifts the other accumulator,
  // whose round follows.
  logic alpha_dither_rise;
  logic alpha_dither_fall;
  logic alpha_dither_ramp;
  logic beta_dither_rise;
  logic beta_dither_fall;
  logic beta_dither_ramp;

  if (STATES == MLSE_WIDE_STATES) begin : g_dither_turn
    logic turn_beta_q;
    logic to_other;
    logic to_beta;

    always_ff @(posedge clk) begin
      if (!rst_n || !dithering) begin
        turn_beta_q <= 1'b0;
      end else if (dither_phase_q == DITHER_RAMP_UP && dither_timer_q == dither_last) begin
        turn_beta_q <= !turn_beta_q;
      end
    end

    assign to_other = (dither_phase_q == DITHER_RAMP_UP) &&
                      (dither_timer_q >= DITHER_TIMER_W'(DITHER_RAMP));
    assign to_beta  = turn_beta_q ^ to_other;

    assign alpha_dither_rise = dither_rise && !to_beta;
    assign alpha_dither_fall = dither_fall && !to_beta;
    assign alpha_dither_ramp = dither_ramp && !to_beta;
    assign beta_dither_rise  = dither_rise && to_beta;
    assign beta_dither_fall  = dither_fall && to_beta;
    assign beta_dither_ramp  = dither_ramp && to_beta;
  end else begin : g_dither_alpha
    assign alpha_dither_rise = dither_rise;
    assign alpha_dither_fall = dither_fall;
    assign alpha_dither_ramp = dither_ramp;
    assign beta_dither_rise  = 1'b0;
    assign beta_dither_fall  = 1'b0;
    assign beta_dither_ramp  = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Window capture
  // ---------------------------------------------------------------------------
  logic [POSITION_W-1:0]               capture_position_q;
  logic [  CURSOR_W-1:0]               cursor;
  logic [      TAPS-1:0][SAMPLE_W-1:0] captured;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_position_q <= FIRST_POSITION;
    end else if (samples.valid) begin
      capture_position_q <= (capture_position_q == LAST_POSITION) ? FIRST_POSITION :
                                                                    capture_position_q + 1'b1;
    end
  end

  dm_adapt_window #(
      .LANES(LANES)
  ) u_window (
      .clk     (clk),
      .rst_n   (rst_n),
      .valid   (samples.valid),
      .sample  (samples.sample),
      .position(capture_position_q),
      .cursor  (cursor),
      .window  (captured)
  );

  // ---------------------------------------------------------------------------
  // Held windows
  // ---------------------------------------------------------------------------
  logic [  SLOT_W-1:0]               slot_q;
  logic [  SLOT_W-1:0]               read_slot;
  logic [WINDOW_W-1:0]               read_word;
  logic [    TAPS-1:0][SAMPLE_W-1:0] held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
    end
  end

  assign read_slot = slot_q - SLOT_W'(READ_LAG);

  // The RAM keeps its words through rst_n. No update comes within 64 cycles
  // of rst_n, and by then every window read was written after it.

  dm_ram_1r1w #(
      .WIDTH(WINDOW_W),
      .DEPTH(SLOTS)
  ) u_windows (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(slot_q),
      .wr_data(captured),
      .rd_en  (1'b1),
      .rd_addr(read_slot),
      .rd_data(read_word)
  );

  always_ff @(posedge clk) begin
    held_q <= read_word;
  end

  // ---------------------------------------------------------------------------
  // Late tap position
  // ---------------------------------------------------------------------------
  // One-hot copy of p(v), stepped by the late tap exactly as the capture
  // pointer is stepped by the samples, so both name the same position.
  logic [LANES-1:0] late_select_q;

  if (STATES == MLSE_WIDE_STATES) begin : g_select_wide
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        late_select_q <= {{(LANES - 3) {1'b0}}, 3'b100};
      end else if (late_tap.valid) begin
        late_select_q <= {late_select_q[LANES-2:2], late_select_q[LANES-1], 2'b00};
      end
    end
  end else begin : g_select_pair
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        late_select_q <= {{(LANES - 2) {1'b0}}, 2'b10};
      end else if (late_tap.valid) begin
        late_select_q <= {late_select_q[LANES-2:1], late_select_q[LANES-1], 1'b0};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error sign and target
  // ---------------------------------------------------------------------------
  logic                              error_pos;
  logic                              error_neg;
  logic                              target_pos;
  logic                              target_neg;
  logic                              prior_valid;
  logic                              prior_pos;
  logic                              prior_neg;
  logic                              second_valid;
  logic                              second_pos;
  logic                              second_neg;
  logic                              pull_up;
  logic                              pull_down;
  logic        [     ADAPT_MU_W-1:0] pull_shift;
  logic                              beta_pull_up;
  logic                              beta_pull_down;
  logic        [     ADAPT_MU_W-1:0] beta_pull_shift;
  logic        [        SCALE_W-1:0] scale;
  logic        [        ALPHA_W-1:0] alpha;
  logic        [SCALE_W+ALPHA_W-1:0] product;
  logic signed [         BETA_W-1:0] beta;
  logic signed [ SCALE_W+BETA_W-1:0] beta_product;

  dm_adapt_error #(
      .LANES (LANES),
      .STATES(STATES)
  ) u_error (
      .y           (late_tap.y),
      .sym         (late_tap.sym),
      .select      (late_select_q),
      .scale       (scale),
      .alpha       (alpha),
      .product     (product),
      .beta        (beta),
      .beta_product(beta_product),
      .error_pos   (error_pos),
      .error_neg   (error_neg),
      .target_pos  (target_pos),
      .target_neg  (target_neg),
      .prior_valid (prior_valid),
      .prior_pos   (prior_pos),
      .prior_neg   (prior_neg),
      .second_valid(second_valid),
      .second_pos  (second_pos),
      .second_neg  (second_neg)
  );

  dm_adapt_target #(
      .STATES(STATES)
  ) u_target (
      .clk             (clk),
      .rst_n           (rst_n),
      .acq_start       (seq.scale_load),
      .mlse_mode       (seq.mlse_mode),
      .update          (update),
      .late_mlse       (late_tap.mlse),
      .alpha_en        (cfg.alpha_en),
      .dither_mode     (dither_mode),
      .dither_rise     (alpha_dither_rise),
      .dither_fall     (alpha_dither_fall),
      .dither_ramp     (alpha_dither_ramp),
      .beta_dither_rise(beta_dither_rise),
      .beta_dither_fall(beta_dither_fall),
      .beta_dither_ramp(beta_dither_ramp),
      .mu_target       (mu_target),
      .init_scale      (seq.scale_init),
      .init_alpha      (cfg.init_alpha),
      .init_beta       (signed'(cfg.init_beta)),
      .error_pos       (error_pos),
      .error_neg       (error_neg),
      .target_pos      (target_pos),
      .target_neg      (target_neg),
      .prior_valid     (prior_valid),
      .prior_pos       (prior_pos),
      .prior_neg       (prior_neg),
      .second_valid    (second_valid),
      .second_pos      (second_pos),
      .second_neg      (second_neg),
      .scale           (scale),
      .alpha           (alpha),
      .product         (product),
      .beta            (beta),
      .beta_product    (beta_product),
      .pull_up         (pull_up),
      .pull_down       (pull_down),
      .pull_shift      (pull_shift),
      .beta_pull_up    (beta_pull_up),
      .beta_pull_down  (beta_pull_down),
      .beta_pull_shift (beta_pull_shift)
  );

  assign target.scale = scale;
  assign target.alpha = alpha;
  assign target.beta  = beta;

  // ---------------------------------------------------------------------------
  // Write sequence
  // ---------------------------------------------------------------------------
  logic [ADAPT_LOG2_W-1:0] commit_log2;
  logic [     CYCLE_W-1:0] phase_mask;
  logic [     CYCLE_W-1:0] count_q;
  logic [     CYCLE_W-1:0] phase;
  logic                    sequence_q;
  logic                    writing;
  logic [    CURSOR_W-1:0] tap_index;
  logic [      COEF_W-1:0] tap_word;

  // COMMIT_LOG2 below 6 acts as 6
  assign commit_log2 = (cfg.commit_log2 < ADAPT_LOG2_W'(ADAPT_COMMIT_MIN)) ?
                       ADAPT_LOG2_W'(ADAPT_COMMIT_MIN) : cfg.commit_log2;
  assign phase_mask = CYCLE_W'((1 << commit_log2) - 1);
  assign phase = count_q & phase_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  // A sequence opens at m = 0 and stops for good at the first cycle that is
  // not running or brings a reload
  always_comb begin
    if (!running || coef.reload || phase > CYCLE_W'(ADAPT_COMMIT_AT)) begin
      writing = 1'b0;
    end else if (phase == '0) begin
      writing = quiet;
    end else begin
      writing = sequence_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sequence_q <= 1'b0;
    end else begin
      sequence_q <= writing && (phase < CYCLE_W'(ADAPT_COMMIT_AT));
    end
  end

  assign tap_index         = phase[CURSOR_W-1:0];

  assign coef.adapt_wr     = writing && (phase <= CYCLE_W'(ADAPT_WRITE_LAST));
  assign coef.adapt_index  = phase[INDEX_W-1:0];
  assign coef.adapt_data   = (phase == CYCLE_W'(ADAPT_WRITE_LAST)) ? COEF_W'(cursor) : tap_word;
  assign coef.adapt_commit = writing && (phase == CYCLE_W'(ADAPT_COMMIT_AT));

  // ---------------------------------------------------------------------------
  // Tap accumulators
  // ---------------------------------------------------------------------------
  dm_adapt_taps #(
      .STATES(STATES)
  ) u_taps (
      .clk            (clk),
      .rst_n          (rst_n),
      .reload         (coef.reload),
      .active         (coef.active),
      .update         (update),
      .error_pos      (error_pos),
      .error_neg      (error_neg),
      .mu             (mu_q),
      .pull_up        (pull_up),
      .pull_down      (pull_down),
      .pull_shift     (pull_shift),
      .beta_pull_up   (beta_pull_up),
      .beta_pull_down (beta_pull_down),
      .beta_pull_shift(beta_pull_shift),
      .window         (held_q),
      .index          (tap_index),
      .cursor         (cursor),
      .word           (tap_word)
  );

  // ---------------------------------------------------------------------------
  // Update count
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] updates_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      updates_q <= '0;
    end else if (update && updates_q != '1) begin
      updates_q <= updates_q + 1'b1;
    end
  end

  assign loop_csr.adapt_updates = updates_q;

  // ---------------------------------------------------------------------------
  // Inputs this unit does not use
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{
    seq.active,
    seq.state,
    seq.locked,
    seq.cdr_run,
    seq.cdr_late,
    seq.track_gains,
    seq.mlse_en,
    seq.path_mlse,
    seq.freq_preset,
    seq.freq_bin,
    cfg.init_scale,
    coef.adapt_enable,
    coef.commit_done,
    coef.commit_src,
    coef.adapt_cancel,
    late_tap.rel,
    late_select_q[0]
  };

endmodule
