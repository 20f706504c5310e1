// =============================================================================
// dm_level_checker.sv : level table updates, INIT and rounding checks
// =============================================================================

module dm_level_checker
  import dm_pkg::*;
#(
    parameter  int LANES   = LANE_WIDTH_DEFAULT,
    parameter  int STATES  = MLSE_STATES,
    localparam int ENTRIES = mlse_entries(STATES)
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           presetn,
    input logic                                           late_valid,
    input logic [             LANES-1:0][        Y_W-1:0] late_y,
    input logic [             LANES-1:0][      SYM_W-1:0] late_sym,
    input logic                                           wr,
    input logic [LEVEL_WIDE_INDEX_W-1:0]                  wr_index,
    input logic [       LEVEL_ACC_W-1:0]                  wr_data,
    input logic [                   1:0]                  wr_bytes,
    input logic                                           init,
    input logic                                           freeze,
    input logic [      LEVEL_STEP_W-1:0]                  step,
    input logic [           SCALE_W-1:0]                  init_scale,
    input logic [           ALPHA_W-1:0]                  init_alpha,
    input logic [            BETA_W-1:0]                  init_beta,
    input logic [           ENTRIES-1:0][LEVEL_ACC_W-1:0] entry,
    input logic [           ENTRIES-1:0][        Y_W-1:0] table_y,
    input logic [     $clog2(LANES)-1:0]                  position
);

  localparam bit WIDE = STATES == MLSE_WIDE_STATES;
  localparam int FIRST = WIDE ? 2 : 1;

  localparam int ENTRY_MAX = (1 << (LEVEL_ACC_W - 1)) - 1;
  localparam int Y_MAX = (1 << (Y_W - 1)) - 1;

  // ---------------------------------------------------------------------------
  // Reference arithmetic
  // ---------------------------------------------------------------------------
  function automatic int clamp(input int value, input int limit);
    if (value > limit) return limit;
    if (value < -limit - 1) return -limit - 1;
    return value;
  endfunction

  function automatic int level_of(input int symbol);
    return 2 * symbol - 3;
  endfunction

  // Entry of a symbol and the one or two symbols before it
  function automatic int index_of(input int current, input int previous, input int earlier);
    if (WIDE) return 16 * current + 4 * previous + earlier;
    return 4 * current + previous;
  endfunction

  // beta is 0 in a four-state build whatever the field holds
  function automatic int init_entry(input int scale, input int alpha, input int beta,
                                    input int index);
    int sum;
    if (WIDE) begin
      sum = scale * (256 * level_of(index / 16) + alpha * level_of((index / 4) % 4) +
                     beta * level_of(index % 4));
    end else begin
      sum = scale * (256 * level_of(index / 4) + alpha * level_of(index % 4));
    end
    return clamp((sum + 2) >>> 2, ENTRY_MAX);
  endfunction

  function automatic int learn_entry(input int value, input int y, input int shift);
    int target;
    target = 64 * y;
    if (target > value) return clamp(value + (1 << shift), ENTRY_MAX);
    if (target < value) return clamp(value - (1 << shift), ENTRY_MAX);
    return value;
  endfunction

  function automatic int write_entry(input logic [LEVEL_ACC_W-1:0] value,
                                     input logic [LEVEL_ACC_W-1:0] data, input logic [1:0] bytes);
    logic [LEVEL_ACC_W-1:0] merged;
    merged = value;
    if (bytes[0]) merged[7:0] = data[7:0];
    if (bytes[1]) merged[15:8] = data[15:8];
    return int'(signed'(merged));
  endfunction

  // ---------------------------------------------------------------------------
  // Start of checking
  // ---------------------------------------------------------------------------
  // The table checks start after the first cycle with presetn low and the
  // learning checks after the first cycle with rst_n low, because the state
  // before them is the random initial state.
  logic regs_started;
  logic lane_started;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      regs_started <= 1'b1;
    end
    if (!rst_n) begin
      lane_started <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Reference pointer, sample and INIT stages
  // ---------------------------------------------------------------------------
  int   position_ref;
  logic sample_valid;
  int   sample_index;
  int   sample_y;
  int   sample_step;
  logic init_pending;
  int   init_scale_ref;
  int   init_alpha_ref;
  int   init_beta_ref;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position_ref <= FIRST;
      sample_valid <= 1'b0;
    end else begin
      if (late_valid) begin
        position_ref <= (position_ref == LANES - 1) ? FIRST : position_ref + 1;
      end
      sample_valid <= late_valid && !freeze;
      sample_index <= index_of(
          int'(late_sym[position_ref]),
          int'(late_sym[position_ref-1]),
          int'(late_sym[position_ref-FIRST])
      );
      sample_y <= int'(signed'(late_y[position_ref]));
      sample_step <= int'(step);
    end
  end

  always_ff @(posedge clk) begin
    init_pending   <= presetn && init;
    init_scale_ref <= int'(init_scale);
    init_alpha_ref <= int'(init_alpha);
    init_beta_ref  <= WIDE ? int'(signed'(init_beta)) : 0;
  end

  // ---------------------------------------------------------------------------
  // Next value of every entry
  // ---------------------------------------------------------------------------
  int expected  [ENTRIES];
  int expected_q[ENTRIES];

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      expected[i] = int'(signed'(entry[i]));
      if (wr && wr_bytes != '0 && int'(wr_index) == i) begin
        expected[i] = write_entry(entry[i], wr_data, wr_bytes);
      end else if (init_pending) begin
        expected[i] = init_entry(init_scale_ref, init_alpha_ref, init_beta_ref, i);
      end else if (sample_valid && sample_index == i) begin
        expected[i] = learn_entry(expected[i], sample_y, sample_step);
      end
    end
  end

  always_ff @(posedge clk) begin
    expected_q <= expected;
  end

  // ---------------------------------------------------------------------------
  // Table checks
  // ---------------------------------------------------------------------------
  a_position_range :
  assert property (disable iff (!lane_started || !rst_n)
      int'(position) >= FIRST && int'(position) <= LANES - 1);

  a_position_follows :
  assert property (disable iff (!lane_started || !rst_n) int'(position) == position_ref);

  a_entries_known :
  assert property (disable iff (!regs_started || !presetn) !$isunknown(entry));

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    a_reset_value :
    assert property (disable iff (!regs_started) presetn && $past(
        !presetn
    ) |-> int'(signed'(entry[i])) == init_entry(
        64, 0, 0, i
    ));

    a_next_value :
    assert property (disable iff (!regs_started || !lane_started || !presetn) $past(
        presetn
    ) |-> int'(signed'(entry[i])) == expected_q[i]);

    a_rounded_level :
    assert property (disable iff (!regs_started || !presetn) int'(signed'(table_y[i])) == clamp(
        (int'(signed'(entry[i])) + 32) >>> 6, Y_MAX
    ));
  end

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_init_load :
  cover property (disable iff (!regs_started || !presetn) init_pending);

  c_learning_update :
  cover property (disable iff (!regs_started || !lane_started || !presetn) sample_valid);

  c_write_over_update :
  cover property (disable iff (!regs_started || !lane_started || !presetn)
      sample_valid && wr && wr_bytes != '0 && int'(wr_index) == sample_index);

endmodule
