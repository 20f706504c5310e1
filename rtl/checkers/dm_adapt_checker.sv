// =============================================================================
// dm_adapt_checker.sv : adaptation writes, commits and target limits
// =============================================================================

module dm_adapt_checker
  import dm_pkg::*;
#(
    parameter int LANES  = LANE_WIDTH_DEFAULT,
    parameter int STATES = MLSE_STATES
) (
    input logic                              clk,
    input logic                              rst_n,
    input coef_owner_e                       owner,
    input logic                              adapt_allow,
    input logic                              freeze,
    input logic                              reload,
    input coef_set_t                         active,
    input logic                              adapt_wr,
    input logic        [         CURSOR_W:0] adapt_index,
    input logic        [         COEF_W-1:0] adapt_data,
    input logic                              adapt_commit,
    input logic                              acq_start,
    input logic                              mlse_mode,
    input logic        [     ADAPT_MU_W-1:0] mu_target,
    input logic                              ramp,
    input logic        [        SCALE_W-1:0] init_scale,
    input logic        [        ALPHA_W-1:0] init_alpha,
    input logic        [         BETA_W-1:0] init_beta,
    input logic        [ TARGET_SCALE_W-1:0] scale_acc,
    input logic        [ TARGET_ALPHA_W-1:0] alpha_acc,
    input logic        [SCALE_W+ALPHA_W-1:0] product,
    input logic                              beta_ramp,
    input logic signed [  TARGET_BETA_W-1:0] beta_acc,
    input logic signed [ SCALE_W+BETA_W-1:0] beta_product,
    input logic signed [         BETA_W-1:0] beta,
    input logic        [        SCALE_W-1:0] scale,
    input logic        [        ALPHA_W-1:0] alpha,
    input logic        [       CURSOR_W-1:0] cursor,
    input logic        [          LANES-1:0] late_select,
    input logic        [        COUNT_W-1:0] updates
);

  localparam int SCALE_ACC_MAX = (1 << TARGET_SCALE_W) - 1;
  localparam int ALPHA_ACC_MAX = (1 << TARGET_ALPHA_W) - 1;

  // ---------------------------------------------------------------------------
  // Start of checking
  // ---------------------------------------------------------------------------
  // Checks start after the first cycle with rst_n low, because the state
  // before it is the random initial state. AA is settled once the lane has
  // been in slicer mode or in rst_n for a cycle. The flags start at 0 by an initial
  // block, since a random initial 1 would arm the checks on that state.
  logic lane_started;
  logic alpha_started;

  initial begin
    lane_started  = 1'b0;
    alpha_started = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_started <= 1'b1;
    end
    if (!rst_n || !mlse_mode) begin
      alpha_started <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  logic                            running;
  logic [    TAPS-1:0][COEF_W-1:0] reload_coef;
  logic [CURSOR_W-1:0]             reload_cursor;
  int                              written_run;
  int                              step;

  assign running = rst_n && (owner == OWNER_ADAPT) && adapt_allow && !freeze;
  assign step = 1 << (TARGET_FRAC - ((int'(mu_target) > ADAPT_TARGET_MAX) ?
                                     ADAPT_TARGET_MAX : int'(mu_target)));

  always_ff @(posedge clk) begin
    if (!rst_n || reload) begin
      reload_coef   <= active.coef;
      reload_cursor <= active.cursor;
    end
  end

  // Length of the run of in-order shadow writes that ends in this cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_run <= 0;
    end else if (adapt_wr && adapt_index == '0) begin
      written_run <= 1;
    end else if (adapt_wr && int'(adapt_index) == written_run) begin
      written_run <= written_run + 1;
    end else begin
      written_run <= 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow writes and commits
  // ---------------------------------------------------------------------------
  a_write_only_running :
  assert property (disable iff (!lane_started) adapt_wr |-> running);

  a_commit_only_running :
  assert property (disable iff (!lane_started) adapt_commit |-> running && !reload);

  a_commit_after_sequence :
  assert property (disable iff (!lane_started)
      adapt_commit |-> written_run == ADAPT_COMMIT_AT && !adapt_wr);

  a_held_cursor_tap :
  assert property (disable iff (!lane_started || !rst_n)
      adapt_wr && adapt_index == (CURSOR_W + 1)'(cursor) |->
      adapt_data == reload_coef[cursor]);

  a_held_precursor_tap :
  assert property (disable iff (!lane_started || !rst_n)
      adapt_wr && cursor != '0 && adapt_index == (CURSOR_W + 1)'(cursor - 1'b1) |->
      adapt_data == reload_coef[cursor-1'b1]);

  a_cursor_word :
  assert property (disable iff (!lane_started || !rst_n)
      adapt_wr && adapt_index == (CURSOR_W + 1)'(TAPS) |->
      adapt_data == COEF_W'(reload_cursor) && cursor == reload_cursor);

  // ---------------------------------------------------------------------------
  // Target accumulators
  // ---------------------------------------------------------------------------
  // A move is a load, a hold, one step either way, or a stop at a limit, so
  // the accumulators never wrap.
  logic mode_seen;
  logic first_mlse;
  logic scale_load;
  int   scale_last;
  int   alpha_last;
  int   step_last;
  int   alpha_step_last;
  int   scale_init_last;
  int   alpha_init_last;
  logic scale_free;
  logic alpha_free;
  logic alpha_first;
  logic alpha_clear;

  assign first_mlse = rst_n && mlse_mode && !mode_seen;
  assign scale_load = !rst_n || acq_start;

  always @(posedge clk) begin
    mode_seen       <= rst_n && mlse_mode;
    scale_last      <= int'(scale_acc);
    alpha_last      <= int'(alpha_acc);
    step_last       <= step;
    alpha_step_last <= ramp ? (1 << TARGET_FRAC) : step;
    scale_init_last <= int'(init_scale) << TARGET_FRAC;
    alpha_init_last <= int'(init_alpha) << TARGET_FRAC;
    scale_free      <= !scale_load;
    alpha_free      <= rst_n && mlse_mode && !first_mlse;
    alpha_first     <= first_mlse;
    alpha_clear     <= !rst_n || !mlse_mode;
  end

  function automatic logic one_move(int value, int last, int move, int limit);
    return value == last || value == last + move || value == last - move || value == limit ||
        value == 0;
  endfunction

  a_scale_moves :
  assert property (disable iff (!lane_started) scale_free |-> one_move(
      int'(scale_acc), scale_last, step_last, SCALE_ACC_MAX
  ));

  a_scale_load :
  assert property (disable iff (!lane_started) !scale_free |-> int'(scale_acc) == scale_init_last);

  a_alpha_moves :
  assert property (disable iff (!lane_started || !alpha_started) alpha_free |-> one_move(
      int'(alpha_acc), alpha_last, alpha_step_last, ALPHA_ACC_MAX
  ));

  a_alpha_clear :
  assert property (disable iff (!lane_started) alpha_clear |-> alpha_acc == '0);

  a_alpha_load :
  assert property (disable iff (!lane_started) alpha_first |-> int'(alpha_acc) == alpha_init_last);

  a_target_outputs :
  assert property (disable iff (!lane_started || !alpha_started)
      scale == scale_acc[TARGET_SCALE_W-1-:SCALE_W] && alpha == alpha_acc[TARGET_ALPHA_W-1-:ALPHA_W]);

  a_product :
  assert property (disable iff (!lane_started || !alpha_started)
      int'(product) == int'(scale) * int'(alpha));

  // ---------------------------------------------------------------------------
  // Position and known values
  // ---------------------------------------------------------------------------
  a_late_position :
  assert property (disable iff (!lane_started) $onehot(late_select) && !late_select[0]);

  // ---------------------------------------------------------------------------
  // Beta
  // ---------------------------------------------------------------------------
  if (STATES == MLSE_WIDE_STATES) begin : g_beta
    localparam int BETA_ACC_MAX = (1 << (TARGET_BETA_W - 1)) - 1;
    localparam int BETA_ACC_MIN = -(1 << (TARGET_BETA_W - 1));

    int beta_last;
    int beta_step_last;
    int beta_init_last;

    always @(posedge clk) begin
      beta_last      <= int'(beta_acc);
      beta_step_last <= beta_ramp ? (1 << TARGET_FRAC) : step;
      beta_init_last <= int'(signed'(init_beta)) <<< TARGET_FRAC;
    end

    // A step that crosses a limit stops at it, so BA never wraps
    function automatic logic beta_move(int value, int last, int move);
      return value == last || value == last + move || value == last - move ||
          (value == BETA_ACC_MAX && last + move > BETA_ACC_MAX) ||
          (value == BETA_ACC_MIN && last - move < BETA_ACC_MIN);
    endfunction

    a_beta_moves :
    assert property (disable iff (!lane_started || !alpha_started) alpha_free |-> beta_move(
        int'(beta_acc), beta_last, beta_step_last
    ));

    a_beta_limits :
    assert property (disable iff (!lane_started || !alpha_started)
        int'(beta_acc) >= BETA_ACC_MIN && int'(beta_acc) <= BETA_ACC_MAX);

    // Cleared at the edge ending every cycle in slicer mode or in rst_n
    a_beta_slicer_zero :
    assert property (disable iff (!lane_started) alpha_clear |-> beta_acc == '0 && beta == '0);

    a_beta_load :
    assert property (disable iff (!lane_started) alpha_first |-> int'(beta_acc) == beta_init_last);

    a_beta_output :
    assert property (disable iff (!lane_started || !alpha_started)
        beta == beta_acc[TARGET_BETA_W-1-:BETA_W]);

    a_beta_product :
    assert property (disable iff (!lane_started || !alpha_started)
        int'(beta_product) == int'(scale) * int'(beta));

    a_late_position_wide :
    assert property (disable iff (!lane_started) !late_select[1]);

    a_known_beta :
    assert property (disable iff (!lane_started || !alpha_started) !$isunknown(
        {beta_acc, beta_product}
    ));

    // BA at either end of its range in MLSE mode
    c_adapt_beta_max :
    cover property (disable iff (!lane_started) mlse_mode && int'(beta_acc) == BETA_ACC_MAX);

    c_adapt_beta_min :
    cover property (disable iff (!lane_started) mlse_mode && int'(beta_acc) == BETA_ACC_MIN);

    c_beta_negative :
    cover property (disable iff (!lane_started) mlse_mode && beta < 0);
  end else begin : g_no_beta
    logic unused_beta;

    assign unused_beta = ^init_beta;

    a_beta_zero :
    assert property (disable iff (!lane_started)
        beta == '0 && beta_acc == '0 && beta_product == '0 && !beta_ramp);
  end

  a_known :
  assert property (disable iff (!lane_started) !$isunknown(
      {adapt_wr, adapt_commit, scale_acc, cursor, updates}
  ) && (!adapt_wr || !$isunknown(
      {adapt_index, adapt_data}
  )));

  a_known_alpha :
  assert property (disable iff (!lane_started || !alpha_started) !$isunknown({alpha_acc, product}));

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_commit :
  cover property (disable iff (!lane_started) adapt_commit);

  c_abandoned :
  cover property (disable iff (!lane_started) written_run > 0 && written_run < ADAPT_COMMIT_AT &&
                                              !adapt_wr);

  c_scale_limit :
  cover property (disable iff (!lane_started) int'(scale_acc) == SCALE_ACC_MAX);

endmodule
