// =============================================================================
// dm_seq_progress_formal.sv : link sequencer leaves every transient state
// =============================================================================

module dm_seq_progress_formal
  import dm_pkg::*;
#(
    parameter int LANES = 32,
    parameter int COUNT_LIMIT = 3,
    parameter int WIN_LOG2_LIMIT = 5,
    parameter int RANK_LOG2_LIMIT = SEQ_RANK_MIN
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         lane_en,
    input logic                         los,
    input logic                         prbs_locked,
    input logic                         mlse_ctrl_en,
    input logic                         relock_cmd,
    input logic                         early_valid,
    input logic        [     LANES-1:0] early_rel,
    input logic                         late_valid,
    input logic        [     LANES-1:0] late_rel,
    input logic                         prop_valid,
    input logic        [CDR_PROP_W-1:0] prop,
    input coef_owner_e                  owner,
    input logic        [   SCALE_W-1:0] scale,
    input seq_cfg_t                     cfg_in,
    input adapt_cfg_t                   adapt_cfg_in
);

  localparam int STAY_W = 16;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  dm_decision_if #(.LANES(LANES)) early_tap ();
  dm_decision_if #(.LANES(LANES)) late_tap ();
  dm_csr_if csr ();
  dm_loop_csr_if loop_csr ();
  dm_target_if target ();
  dm_coef_if coef ();
  dm_level_host_if level ();
  dm_phase_if phase ();
  dm_seq_if seq ();

  dm_seq #(
      .LANES(LANES)
  ) u_unit (
      .clk      (clk),
      .rst_n    (rst_n),
      .early_tap(early_tap),
      .late_tap (late_tap),
      .csr      (csr),
      .loop_csr (loop_csr),
      .target   (target),
      .coef     (coef),
      .level    (level),
      .phase    (phase),
      .seq      (seq)
  );

  assign early_tap.valid     = early_valid;
  assign early_tap.mlse      = 1'b0;
  assign early_tap.y         = '0;
  assign early_tap.sym       = '0;
  assign early_tap.rel       = early_rel;
  assign late_tap.valid      = late_valid;
  assign late_tap.mlse       = 1'b0;
  assign late_tap.y          = '0;
  assign late_tap.sym        = '0;
  assign late_tap.rel        = late_rel;
  assign csr.lane_en         = lane_en;
  assign csr.los             = los;
  assign csr.prbs_locked     = prbs_locked;
  assign csr.mlse_en         = mlse_ctrl_en;
  assign loop_csr.seq_cfg    = cfg_in;
  assign loop_csr.adapt_cfg  = adapt_cfg_in;
  assign loop_csr.relock_cmd = relock_cmd;
  assign target.scale        = scale;
  assign target.alpha        = '0;
  assign target.acquire      = 1'b0;
  assign coef.owner          = owner;
  assign coef.commit_done    = 1'b0;
  assign coef.commit_src     = COMMIT_NONE;
  assign phase.prop_valid    = prop_valid;
  assign phase.prop          = prop;

  // ---------------------------------------------------------------------------
  // Start in reset with small, fixed settings
  // ---------------------------------------------------------------------------
  // AUTO may change in any cycle. The other settings stay as written, with
  // every window count at most COUNT_LIMIT, windows of at most
  // 2**WIN_LOG2_LIMIT cycles and ranking slots of at most
  // 2**(RANK_LOG2_LIMIT+1) cycles. The early fail settings are free.
  logic     started_q = 1'b0;
  seq_cfg_t cfg_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    cfg_q     <= cfg_in;
  end

  function automatic logic [STAY_W-1:0] at_least_one(input logic [SEQ_WINDOWS_W-1:0] count);
    return (count == '0) ? STAY_W'(1) : STAY_W'(count);
  endfunction

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (cfg_in[$bits(seq_cfg_t)-2:0] == cfg_q[$bits(seq_cfg_t)-2:0]);
    end
    assume (int'(cfg_in.win_log2) <= WIN_LOG2_LIMIT);
    assume (int'(cfg_in.bin_count) <= COUNT_LIMIT);
    assume (int'(cfg_in.dwell) <= COUNT_LIMIT);
    assume (int'(cfg_in.lock_good) <= COUNT_LIMIT);
    assume (int'(cfg_in.phase_timeout) <= COUNT_LIMIT);
    assume (int'(cfg_in.train) <= COUNT_LIMIT);
    assume (int'(cfg_in.mlse_windows) <= COUNT_LIMIT);
    assume (int'(cfg_in.lol_count) <= COUNT_LIMIT);
    assume (int'(cfg_in.rank_log2) <= RANK_LOG2_LIMIT);
  end

  // ---------------------------------------------------------------------------
  // Bounds from the settings
  // ---------------------------------------------------------------------------
  logic [STAY_W-1:0] window;
  logic [STAY_W-1:0] presets_used;
  logic [STAY_W-1:0] slot_log2;
  logic [STAY_W-1:0] rank_bound;
  logic [STAY_W-1:0] bin_cycles;
  logic [STAY_W-1:0] bin_total;
  logic [STAY_W-1:0] freq_bound;
  logic [STAY_W-1:0] phase_bound;
  logic [STAY_W-1:0] train_bound;
  logic [STAY_W-1:0] mlse_bound;
  logic [STAY_W-1:0] state_bound;
  logic [STAY_W-1:0] before_state;
  logic [STAY_W-1:0] acquire_bound;

  assign window      = STAY_W'(1) << ((cfg_in.win_log2 < SEQ_WIN_W'(SEQ_WIN_MIN)) ?
                                      SEQ_WIN_MIN : int'(cfg_in.win_log2));
  assign presets_used = (cfg_in.rank_count == '0) ? STAY_W'(1) :
                        (cfg_in.rank_count > SEQ_RANK_COUNT_W'(PRESETS)) ? STAY_W'(PRESETS) :
                        STAY_W'(cfg_in.rank_count);
  assign slot_log2   = (cfg_in.rank_log2 < SEQ_RANK_LOG2_W'(SEQ_RANK_MIN)) ?
                       STAY_W'(SEQ_RANK_MIN + 1) : STAY_W'(cfg_in.rank_log2) + 1'b1;
  assign rank_bound = presets_used << slot_log2;
  assign bin_cycles = at_least_one(cfg_in.dwell) * window;
  assign bin_total = at_least_one(SEQ_WINDOWS_W'(cfg_in.bin_count));
  assign freq_bound = presets_used * bin_total * bin_cycles;
  assign phase_bound = at_least_one(cfg_in.phase_timeout) * window;
  assign train_bound = at_least_one(cfg_in.train) * window;
  assign mlse_bound = STAY_W'(SEQ_MLSE_FILL) + at_least_one(cfg_in.mlse_windows) * window;
  assign acquire_bound = rank_bound + freq_bound + phase_bound + train_bound + mlse_bound;

  always_comb begin
    case (seq.state)
      SEQ_RANK: begin
        state_bound  = rank_bound;
        before_state = '0;
      end
      SEQ_FREQ_SEARCH: begin
        state_bound  = freq_bound;
        before_state = rank_bound;
      end
      SEQ_PHASE_LOCK: begin
        state_bound  = phase_bound;
        before_state = rank_bound + freq_bound;
      end
      SEQ_TRAIN: begin
        state_bound  = train_bound;
        before_state = rank_bound + freq_bound + phase_bound;
      end
      SEQ_MLSE_ENABLE: begin
        state_bound  = mlse_bound;
        before_state = rank_bound + freq_bound + phase_bound + train_bound;
      end
      default: begin
        state_bound  = '1;
        before_state = '0;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Cycles in the state and in the acquisition
  // ---------------------------------------------------------------------------
  // Both counts start from 0 in the first cycle of a state or of the
  // acquisition after wait for signal, and a relock starts them again.
  seq_state_e              state_q;
  logic       [STAY_W-1:0] stay_q;
  logic       [STAY_W-1:0] acquire_q;
  logic       [STAY_W-1:0] stay;
  logic       [STAY_W-1:0] acquire;
  logic                    transient;

  assign transient = seq.state inside {SEQ_RANK, SEQ_FREQ_SEARCH, SEQ_PHASE_LOCK, SEQ_TRAIN,
                                       SEQ_MLSE_ENABLE};
  assign stay = (seq.state != state_q || seq.acq_start) ? '0 : stay_q + 1'b1;
  assign acquire = !transient ? '0 : (state_q == SEQ_WAIT_SIGNAL) ? '0 : acquire_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= SEQ_DISABLED;
      stay_q    <= '0;
      acquire_q <= '0;
    end else begin
      state_q   <= seq.state;
      stay_q    <= stay;
      acquire_q <= acquire;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started_q && rst_n) begin
      if (transient) begin
        assert (stay < state_bound);
        assert (acquire <= before_state + stay);
        assert (acquire < acquire_bound);
      end
    end

    // Requests toward the coefficient banks, which the ownership proof
    // takes as given
    if (started_q) begin
      assert (coef.adapt_enable == (seq.state inside {SEQ_DISABLED, SEQ_TRAIN, SEQ_MLSE_ENABLE,
                                                      SEQ_LOCKED}));
      if (coef.seq_shadow) begin
        assert (owner == OWNER_HOST && seq.state == SEQ_MLSE_ENABLE);
      end
      assert (coef.seq_hold == (seq.state inside {SEQ_WAIT_SIGNAL, SEQ_RANK, SEQ_FREQ_SEARCH,
                                                  SEQ_PHASE_LOCK, SEQ_TRAIN}));
      if (coef.seq_preset) begin
        assert (coef.seq_hold);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------
  // The timer, window, bin and preset counts fix the cycles spent in the
  // state, or bound them in the search, where an early fail shortens a bin,
  // so the bound above is inductive once these are asserted with it.
  logic [SEQ_WIN_W-1:0] win_log2;
  logic [   STAY_W-1:0] timer;
  logic [   STAY_W-1:0] windows;
  logic [   STAY_W-1:0] bin;
  logic [   STAY_W-1:0] position;

  assign win_log2   = (cfg_in.win_log2 < SEQ_WIN_W'(SEQ_WIN_MIN)) ? SEQ_WIN_W'(SEQ_WIN_MIN) : cfg_in.win_log2;
  assign timer = STAY_W'(u_unit.timer_q);
  assign windows = STAY_W'(u_unit.windows_q);
  assign bin = STAY_W'(u_unit.bin_q);
  assign position = STAY_W'(u_unit.position_q);

  always_comb begin
    if (started_q && rst_n && transient) begin
      if (seq.state == SEQ_MLSE_ENABLE && !u_unit.moved_q) begin
        assert (timer < STAY_W'(SEQ_MLSE_FILL));
        assert (stay == timer);
      end else begin
        assert (windows == (timer >> win_log2));
      end

      case (seq.state)
        SEQ_RANK: begin
          assert (timer < rank_bound);
          assert (stay == timer);
        end
        SEQ_FREQ_SEARCH: begin
          assert (timer < bin_cycles);
          assert (bin < bin_total);
          assert (position < presets_used);
          assert (stay <= (position * bin_total + bin) * bin_cycles + timer);
        end
        SEQ_PHASE_LOCK, SEQ_TRAIN: begin
          assert (stay == timer);
        end
        SEQ_MLSE_ENABLE: begin
          if (u_unit.moved_q) begin
            assert (stay == STAY_W'(SEQ_MLSE_FILL) + timer);
          end
        end
        default: begin
        end
      endcase
    end
  end

endmodule
