// =============================================================================
// dm_prbs31_check.sv : self-synchronising PRBS31 checker with counters
// =============================================================================

module dm_prbs31_check
  import dm_pkg::*;
#(
    parameter int BITS = 2 * LANE_WIDTH_DEFAULT
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic [        BITS-1:0] in_data,
    input  logic                    in_enable,
    input  logic [PRBS_BURST_W-1:0] in_burst,
    input  logic                    clear,
    output logic                    locked,
    output logic [     COUNT_W-1:0] errors,
    output logic [     COUNT_W-1:0] beats
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int ORDER = PRBS_ORDER;
  localparam int TAP = PRBS_TAP;
  localparam int GROUP = 32;
  localparam int GROUPS = BITS / GROUP;
  localparam int GROUP_W = $clog2(GROUP) + 1;
  localparam int VECTOR_W = GROUP_W + $clog2(GROUPS);

  if (BITS % GROUP != 0 || BITS < ORDER) begin : g_bad_width
    $error("dm_prbs31_check needs a multiple of %0d bits", GROUP);
  end

  // The lock decision below is unrolled for two clean vectors
  if (PRBS_LOCK_BEATS != 2) begin : g_bad_lock_beats
    $error("dm_prbs31_check locks after exactly two clean vectors");
  end

  typedef logic [ORDER-1:0] state_t;

  // ---------------------------------------------------------------------------
  // Sequence arithmetic
  // ---------------------------------------------------------------------------
  // A state holds the last ORDER bits of the sequence, oldest in bit 0. Every
  // later bit is a fixed XOR of state bits, tabulated here once.
  function automatic logic [BITS+ORDER-1:0][ORDER-1:0] sequence_masks();
    logic [BITS+ORDER-1:0][ORDER-1:0] masks;
    for (int t = 0; t < BITS + ORDER; t++) begin
      if (t < ORDER) begin
        masks[t] = state_t'(1) << t;
      end else begin
        masks[t] = masks[t-ORDER] ^ masks[t-TAP];
      end
    end
    return masks;
  endfunction

  localparam logic [BITS+ORDER-1:0][ORDER-1:0] MASKS = sequence_masks();

  function automatic logic [BITS-1:0] expand(input state_t state);
    logic [BITS-1:0] bits;
    for (int i = 0; i < BITS; i++) begin
      bits[i] = ^(MASKS[ORDER+i] & state);
    end
    return bits;
  endfunction

  function automatic state_t advance(input state_t state);
    state_t next;
    for (int j = 0; j < ORDER; j++) begin
      next[j] = ^(MASKS[BITS+j] & state);
    end
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 0: prediction from the received bits
  // ---------------------------------------------------------------------------
  state_t                  history;
  logic   [BITS+ORDER-1:0] received;
  logic   [    GROUPS-1:0] group_dirty;
  logic                    seed_zero;

  assign received  = {in_data, history};
  assign seed_zero = !(|in_data[BITS-1-:ORDER]);

  for (genvar g = 0; g < GROUPS; g++) begin : g_predict
    logic [GROUP-1:0] miss;
    for (genvar b = 0; b < GROUP; b++) begin : g_bit
      localparam int K = ORDER + g * GROUP + b;
      assign miss[b] = received[K] ^ received[K-TAP] ^ received[K-ORDER];
    end
    assign group_dirty[g] = |miss;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history <= '0;
    end else if (in_valid) begin
      history <= in_data[BITS-1-:ORDER];
    end
  end

  logic                    valid_1;
  logic                    enable_1;
  logic [PRBS_BURST_W-1:0] burst_1;
  logic [        BITS-1:0] data_1;
  logic [      GROUPS-1:0] dirty_1;
  logic                    seed_zero_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1     <= 1'b0;
      enable_1    <= 1'b0;
      burst_1     <= '0;
      data_1      <= '0;
      dirty_1     <= '0;
      seed_zero_1 <= 1'b0;
    end else begin
      valid_1     <= in_valid;
      enable_1    <= in_enable;
      burst_1     <= in_burst;
      data_1      <= in_data;
      dirty_1     <= group_dirty;
      seed_zero_1 <= seed_zero;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: compare with the reference
  // ---------------------------------------------------------------------------
  // The reference restarts from the received bits when the checker locks.
  // Whether the next vector starts a lock depends on the lock state before
  // the previous vector, and so on the burst count that stage 3 finishes in
  // this same cycle. That loop sets the depth of stages 1 to 3.
  logic   clean_1;
  logic   clean_2;
  logic   valid_2;
  logic   enable_2;
  logic   lock_after;
  logic   run_after;
  logic   relock;
  state_t reference;

  // A vector ending in 31 zero bits is never clean, because zeros obey the
  // recurrence but are not the sequence. The flag is registered in stage 0 to
  // keep a 31-input OR out of the relock loop.
  assign clean_1 = !(|dirty_1) && !seed_zero_1;
  assign relock  = valid_1 && enable_1 && clean_1 && valid_2 && enable_2 && clean_2 &&
                   !lock_after && !run_after;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference <= '0;
    end else if (valid_1) begin
      reference <= relock ? data_1[BITS-1-:ORDER] : advance(reference);
    end
  end

  logic [PRBS_BURST_W-1:0] burst_2;
  logic [        BITS-1:0] wrong_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2  <= 1'b0;
      enable_2 <= 1'b0;
      burst_2  <= '0;
      clean_2  <= 1'b0;
      wrong_2  <= '0;
    end else begin
      valid_2  <= valid_1;
      enable_2 <= enable_1;
      burst_2  <= burst_1;
      clean_2  <= clean_1;
      wrong_2  <= data_1 ^ expand(reference);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: count per group
  // ---------------------------------------------------------------------------
  logic [GROUPS-1:0][GROUP_W-1:0] group_count;

  for (genvar g = 0; g < GROUPS; g++) begin : g_count
    dm_adder_tree #(
        .INPUTS(GROUP),
        .IN_W  (1)
    ) u_tree (
        .terms(wrong_2[g*GROUP+:GROUP]),
        .sum  (group_count[g])
    );
  end

  logic                                 valid_3;
  logic                                 enable_3;
  logic                                 clean_3;
  logic [PRBS_BURST_W-1:0]              burst_3;
  logic [      GROUPS-1:0][GROUP_W-1:0] count_3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_3  <= 1'b0;
      enable_3 <= 1'b0;
      clean_3  <= 1'b0;
      burst_3  <= '0;
      count_3  <= '0;
    end else begin
      valid_3  <= valid_2;
      enable_3 <= enable_2;
      clean_3  <= clean_2;
      burst_3  <= burst_2;
      count_3  <= group_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: vector count and lock state
  // ---------------------------------------------------------------------------
  logic [VECTOR_W-1:0] vector_count;

  dm_adder_tree #(
      .INPUTS(GROUPS),
      .IN_W  (GROUP_W)
  ) u_total (
      .terms(count_3),
      .sum  (vector_count)
  );

  // lock_state and run_state hold the state before the vector in stage 3.
  // run_state marks one clean vector seen while unlocked.
  logic lock_state;
  logic run_state;
  logic checked;
  logic burst_hit;

  assign checked   = valid_3 && enable_3 && lock_state;
  assign burst_hit = checked && (burst_3 != '0) && (int'(vector_count) >= int'(burst_3));

  always_comb begin
    lock_after = lock_state;
    run_after  = 1'b0;
    if (valid_3) begin
      if (!enable_3) begin
        lock_after = 1'b0;
      end else if (lock_state) begin
        lock_after = !burst_hit;
      end else if (clean_3 && run_state) begin
        lock_after = 1'b1;
      end else begin
        run_after = clean_3;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_state <= 1'b0;
      run_state  <= 1'b0;
    end else begin
      lock_state <= lock_after;
      run_state  <= run_after;
    end
  end

  assign locked = lock_state;

  // ---------------------------------------------------------------------------
  // Stage 4: counters
  // ---------------------------------------------------------------------------
  logic                checked_4;
  logic [VECTOR_W-1:0] count_4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_4 <= 1'b0;
      count_4   <= '0;
    end else begin
      checked_4 <= checked;
      count_4   <= checked ? vector_count : '0;
    end
  end

  logic [COUNT_W:0] errors_sum;
  logic [COUNT_W:0] beats_sum;

  assign errors_sum = {1'b0, errors} + (COUNT_W + 1)'(count_4);
  assign beats_sum  = {1'b0, beats} + 1'b1;

  // A clear in the cycle of an increment wins and the increment is lost.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      errors <= '0;
      beats  <= '0;
    end else if (checked_4) begin
      errors <= errors_sum[COUNT_W] ? '1 : errors_sum[COUNT_W-1:0];
      beats  <= beats_sum[COUNT_W] ? '1 : beats_sum[COUNT_W-1:0];
    end
  end

endmodule
