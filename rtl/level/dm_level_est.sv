// =============================================================================
// dm_level_est.sv : level table learned from the late tap
// =============================================================================

module dm_level_est
  import dm_pkg::*;
#(
    parameter int LANES  = LANE_WIDTH_DEFAULT,
    parameter int STATES = MLSE_STATES
) (
    input logic                clk,
    input logic                rst_n,
    input logic                presetn,
    input logic                follow,
    input logic                acquire,
          dm_decision_if.snk   late_tap,
          dm_level_host_if.est host,
          dm_level_if.est      level
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int ENTRIES = mlse_entries(STATES);
  localparam bit WIDE = STATES == MLSE_WIDE_STATES;
  localparam int INDEX_W = $clog2(ENTRIES);
  localparam int MEMORY = WIDE ? 2 : 1;  // symbols ahead of the current one in an index
  localparam int POSITION_W = $clog2(LANES);
  localparam int ENTRY_BYTES = LEVEL_ACC_W / 8;
  localparam int SUM_W = LEVEL_ACC_W + 1;
  localparam int ROUND_W = SUM_W - LEVEL_FRAC;

  // alpha has 8 fraction bits and an entry 6, so INIT drops 2 when rounding
  localparam int ALPHA_FRAC = 8;
  localparam int INIT_SHIFT = ALPHA_FRAC - LEVEL_FRAC;
  localparam int PRODUCT_W = SCALE_W + ALPHA_W;
  localparam int TERM_W = PRODUCT_W + 2;
  localparam int INIT_W = TERM_W + 2;
  localparam int INIT_OUT_W = INIT_W - INIT_SHIFT;
  localparam int BETA3_W = BETA_W + 2;
  localparam int BETA_PRODUCT_W = SCALE_W + 1 + BETA_W;
  localparam int BETA_TERM_W = SCALE_W + 1 + BETA3_W;
  localparam int RESET_SCALE = 64;

  localparam int ENTRY_MAX = (1 << (LEVEL_ACC_W - 1)) - 1;
  localparam int ENTRY_MIN = -(1 << (LEVEL_ACC_W - 1));
  localparam int Y_MAX = (1 << (Y_W - 1)) - 1;
  localparam int Y_MIN = -(1 << (Y_W - 1));

  localparam logic [POSITION_W-1:0] FIRST_POSITION = POSITION_W'(MEMORY);
  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(LANES - 1);

  typedef logic signed [LEVEL_ACC_W-1:0] entry_t;
  typedef logic signed [INIT_OUT_W-1:0] wide_t;
  typedef logic signed [Y_W-1:0] y_t;
  typedef logic [ENTRIES-1:0][LEVEL_ACC_W-1:0] table_t;

  if (LANES < MEMORY + 1) begin : g_lanes_check
    $error("dm_level_est needs a position with its whole index in the vector");
  end

  if (STATES != MLSE_STATES && STATES != MLSE_WIDE_STATES) begin : g_states_check
    $error("STATES must be 4 or 8");
  end

  if (BETA_TERM_W > INIT_W) begin : g_width_check
    $error("dm_level_est INIT sum is narrower than its beta term");
  end

  // ---------------------------------------------------------------------------
  // Arithmetic helpers
  // ---------------------------------------------------------------------------
  function automatic entry_t saturate_entry(input wide_t value);
    if (value > wide_t'(ENTRY_MAX)) begin
      return entry_t'(ENTRY_MAX);
    end
    if (value < wide_t'(ENTRY_MIN)) begin
      return entry_t'(ENTRY_MIN);
    end
    return entry_t'(value);
  endfunction

  function automatic y_t saturate_y(input logic signed [ROUND_W-1:0] value);
    if (value > ROUND_W'(Y_MAX)) begin
      return y_t'(Y_MAX);
    end
    if (value < ROUND_W'(Y_MIN)) begin
      return y_t'(Y_MIN);
    end
    return y_t'(value);
  endfunction

  function automatic int symbol_level(input int symbol);
    return 2 * symbol - 3;
  endfunction

  // Symbols of an entry, current one in the top bits
  function automatic int current_of(input int index);
    return index >> (SYM_W * MEMORY);
  endfunction

  function automatic int previous_of(input int index);
    return (index >> (SYM_W * (MEMORY - 1))) % (1 << SYM_W);
  endfunction

  function automatic int before_of(input int index);
    return index % (1 << SYM_W);
  endfunction

  function automatic table_t reset_table();
    table_t result;
    int     product;
    for (int i = 0; i < ENTRIES; i++) begin
      product   = RESET_SCALE * (symbol_level(current_of(i)) << ALPHA_FRAC);
      result[i] = LEVEL_ACC_W'((product + (1 << (INIT_SHIFT - 1))) >>> INIT_SHIFT);
    end
    return result;
  endfunction

  localparam table_t RESET_TABLE = reset_table();

  // ---------------------------------------------------------------------------
  // Position pointer and sample stage
  // ---------------------------------------------------------------------------
  logic [  POSITION_W-1:0] position_q;
  logic                    sample_valid_q;
  logic [     INDEX_W-1:0] sample_index_q;
  y_t                      sample_y_q;
  logic [LEVEL_STEP_W-1:0] sample_step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position_q     <= FIRST_POSITION;
      sample_valid_q <= 1'b0;
    end else begin
      if (late_tap.valid) begin
        position_q <= (position_q == LAST_POSITION) ? FIRST_POSITION : position_q + 1'b1;
      end
      sample_valid_q <= late_tap.valid && (!host.freeze || follow);
    end
  end

  // Learning step
  // Each of the 64 entries is updated a quarter as often as one of 16, so the
  // eight-state table takes two more step bits while the acquisition gear runs.
  localparam logic [LEVEL_STEP_W-1:0] STEP_MAX = '1;
  localparam logic [LEVEL_STEP_W-1:0] GEAR_STEP = LEVEL_STEP_W'(2);

  logic [LEVEL_STEP_W-1:0] learn_step;

  if (WIDE) begin : g_gear_step
    logic [LEVEL_STEP_W:0] raised_step;

    assign raised_step = {1'b0, host.step} + {1'b0, GEAR_STEP};
    assign learn_step  = !acquire ? host.step :
                         raised_step > {1'b0, STEP_MAX} ? STEP_MAX : raised_step[LEVEL_STEP_W-1:0];
  end else begin : g_plain_step
    logic unused_acquire;

    assign unused_acquire = acquire;
    assign learn_step     = host.step;
  end

  always_ff @(posedge clk) begin
    if (late_tap.valid) begin
      sample_y_q    <= late_tap.y[position_q];
      sample_step_q <= learn_step;
    end
  end

  if (WIDE) begin : g_wide_index
    // Every position is wired to its two predecessors, so a single mux on
    // the position picks the whole index with no decrement ahead of it.
    logic [LANES-1:0][INDEX_W-1:0] position_index;

    for (genvar p = 0; p < LANES; p++) begin : g_position
      if (p < MEMORY) begin : g_unused
        assign position_index[p] = '0;
      end else begin : g_used
        assign position_index[p] = {late_tap.sym[p], late_tap.sym[p-1], late_tap.sym[p-2]};
      end
    end

    always_ff @(posedge clk) begin
      if (late_tap.valid) begin
        sample_index_q <= position_index[position_q];
      end
    end
  end else begin : g_index
    always_ff @(posedge clk) begin
      if (late_tap.valid) begin
        sample_index_q <= {late_tap.sym[position_q], late_tap.sym[position_q-1'b1]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INIT products
  // ---------------------------------------------------------------------------
  logic                 init_load_q;
  logic [  SCALE_W-1:0] init_scale_q;
  logic [  SCALE_W+1:0] init_scale3_q;
  logic [PRODUCT_W-1:0] alpha_product_q;
  logic [   TERM_W-1:0] alpha_product3_q;
  logic                 init_request;
  logic [  SCALE_W-1:0] request_scale;
  logic [  ALPHA_W-1:0] request_alpha;
  logic [  ALPHA_W+1:0] alpha3;

  // Sequencer INIT wins over a host INIT in the same cycle
  assign init_request  = host.init | host.seq_init;
  assign request_scale = host.seq_init ? host.seq_scale : host.init_scale;
  assign request_alpha = host.seq_init ? host.seq_alpha : host.init_alpha;
  assign alpha3 = (ALPHA_W + 2)'(request_alpha) + (ALPHA_W + 2)'({request_alpha, 1'b0});

  always_ff @(posedge clk) begin
    if (!presetn) begin
      init_load_q <= 1'b0;
    end else begin
      init_load_q <= init_request;
    end
  end

  always_ff @(posedge clk) begin
    if (init_request) begin
      init_scale_q     <= request_scale;
      init_scale3_q    <= (SCALE_W + 2)'(request_scale) + (SCALE_W + 2)'({request_scale, 1'b0});
      alpha_product_q  <= PRODUCT_W'(request_scale) * PRODUCT_W'(request_alpha);
      alpha_product3_q <= TERM_W'(request_scale) * TERM_W'(alpha3);
    end
  end

  // Beta products, signed
  if (WIDE) begin : g_beta
    logic signed [         SCALE_W:0] scale_signed;
    logic signed [        BETA_W-1:0] request_beta;
    logic signed [       BETA3_W-1:0] beta_single;
    logic signed [       BETA3_W-1:0] beta3;
    logic signed [BETA_PRODUCT_W-1:0] beta_product_q;
    logic signed [   BETA_TERM_W-1:0] beta_product3_q;

    assign scale_signed = signed'({1'b0, request_scale});
    assign request_beta = host.seq_init ? host.seq_beta : host.init_beta;
    assign beta_single  = BETA3_W'(request_beta);
    assign beta3        = beta_single + (beta_single <<< 1);

    always_ff @(posedge clk) begin
      if (init_request) begin
        beta_product_q  <= BETA_PRODUCT_W'(scale_signed) * BETA_PRODUCT_W'(request_beta);
        beta_product3_q <= BETA_TERM_W'(scale_signed) * BETA_TERM_W'(beta3);
      end
    end
  end else begin : g_no_beta
    logic unused_beta;
    assign unused_beta = ^{host.init_beta, host.seq_beta};
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  table_t             entry_q;
  entry_t             target;
  logic   [SUM_W-1:0] delta;

  assign target = {sample_y_q, {LEVEL_FRAC{1'b0}}};
  assign delta  = SUM_W'(1) << sample_step_q;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    localparam int CURRENT = symbol_level(current_of(i));
    localparam int PREVIOUS = symbol_level(previous_of(i));
    localparam int BEFORE = symbol_level(before_of(i));
    localparam logic [INIT_W-1:0] INIT_ROUND =
        INIT_W'((1 << (INIT_SHIFT - 1)) + int'(CURRENT < 0) + int'(PREVIOUS < 0));

    entry_t entry;
    assign entry = entry_t'(entry_q[i]);

    // Host write
    // A write that strobes neither byte of the entry is no write to it, so it
    // leaves INIT and learning alone.
    logic   host_hit;
    entry_t written;

    // A four-state build has no entry above 15, so a write there is dropped.
    assign host_hit = host.wr && (|host.wr_bytes) && (host.wr_index == LEVEL_WIDE_INDEX_W'(i));

    for (genvar b = 0; b < ENTRY_BYTES; b++) begin : g_byte
      assign written[8*b+:8] = host.wr_bytes[b] ? host.wr_data[8*b+:8] : entry[8*b+:8];
    end

    // INIT value
    // A negative term enters as its ones' complement, and the missing ones
    // are added to the rounding constant, so each entry costs one carry chain.
    logic   [INIT_W-1:0] scale_term;
    logic   [INIT_W-1:0] alpha_term;
    logic   [INIT_W-1:0] init_sum;
    entry_t              init_value;

    if (CURRENT == 3 || CURRENT == -3) begin : g_scale_outer
      assign scale_term = INIT_W'({init_scale3_q, {ALPHA_FRAC{1'b0}}});
    end else begin : g_scale_inner
      assign scale_term = INIT_W'({init_scale_q, {ALPHA_FRAC{1'b0}}});
    end

    if (PREVIOUS == 3 || PREVIOUS == -3) begin : g_alpha_outer
      assign alpha_term = INIT_W'(alpha_product3_q);
    end else begin : g_alpha_inner
      assign alpha_term = INIT_W'(alpha_product_q);
    end

    if (WIDE) begin : g_three_terms
      localparam logic [INIT_W-1:0] WIDE_ROUND = INIT_ROUND + INIT_W'(BEFORE < 0);

      logic [INIT_W-1:0] beta_term;

      if (BEFORE == 3 || BEFORE == -3) begin : g_beta_outer
        assign beta_term = INIT_W'(g_beta.beta_product3_q);
      end else begin : g_beta_inner
        assign beta_term = INIT_W'(g_beta.beta_product_q);
      end

      assign init_sum = (CURRENT < 0 ? ~scale_term : scale_term) +
                        (PREVIOUS < 0 ? ~alpha_term : alpha_term) +
                        (BEFORE < 0 ? ~beta_term : beta_term) + WIDE_ROUND;
    end else begin : g_two_terms
      assign init_sum = (CURRENT < 0 ? ~scale_term : scale_term) +
                        (PREVIOUS < 0 ? ~alpha_term : alpha_term) + INIT_ROUND;
    end

    assign init_value = saturate_entry(wide_t'(signed'(init_sum) >>> INIT_SHIFT));

    // Learning update
    logic                    learn_hit;
    logic signed [SUM_W-1:0] raised;
    logic signed [SUM_W-1:0] lowered;
    entry_t                  learned;

    assign learn_hit = sample_valid_q && (sample_index_q == INDEX_W'(i));
    assign raised    = SUM_W'(entry) + delta;
    assign lowered   = SUM_W'(entry) - delta;

    always_comb begin
      if (target > entry) begin
        learned = saturate_entry(wide_t'(raised));
      end else if (target < entry) begin
        learned = saturate_entry(wide_t'(lowered));
      end else begin
        learned = entry;
      end
    end

    // Host write over INIT over learning
    always_ff @(posedge clk) begin
      if (!presetn) begin
        entry_q[i] <= RESET_TABLE[i];
      end else if (host_hit) begin
        entry_q[i] <= written;
      end else if (init_load_q) begin
        entry_q[i] <= init_value;
      end else if (learn_hit) begin
        entry_q[i] <= learned;
      end
    end

    // Rounded level toward the MLSE
    logic signed [ROUND_W-1:0] rounded;

    assign rounded = ROUND_W'((SUM_W'(entry) + SUM_W'(1 << (LEVEL_FRAC - 1))) >>> LEVEL_FRAC);
    assign level.table_y[i] = saturate_y(rounded);
  end

  assign host.entry = entry_q;

endmodule
