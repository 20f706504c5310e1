// =============================================================================
// dm_ingress_los.sv : windowed loss-of-signal detector
// =============================================================================

module dm_ingress_los
  import dm_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                valid,
    input  logic     [SLICES-1:0][SAMPLE_W-1:0] sample,
    input  los_cfg_t                            cfg,
    output logic                                los
);

  localparam int GROUPS = 4;
  localparam int GROUP_SIZE = SLICES / GROUPS;
  localparam int MAGNITUDE_W = SAMPLE_W;
  localparam int GROUP_W = MAGNITUDE_W + $clog2(GROUP_SIZE);
  localparam int VECTOR_W = MAGNITUDE_W + $clog2(SLICES);
  localparam int WINDOW_LOG2_MAX = (1 << LOS_WIN_W) - 1;
  localparam int WINDOW_W = VECTOR_W + WINDOW_LOG2_MAX;
  localparam int POSITION_LOG2 = $clog2(SLICES);

  // ---------------------------------------------------------------------------
  // Magnitudes and group sums
  // ---------------------------------------------------------------------------
  logic [GROUPS-1:0][GROUP_W-1:0] group_sum_q;
  logic                           group_valid_q;

  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      logic [GROUP_W-1:0] total;
      total = '0;
      for (int i = 0; i < GROUP_SIZE; i++) begin
        logic [SAMPLE_W-1:0]    value;
        logic [MAGNITUDE_W-1:0] magnitude;
        value     = sample[group*GROUP_SIZE+i];
        magnitude = value[SAMPLE_W-1] ? -value : value;
        total += GROUP_W'(magnitude);
      end
      group_sum_q[group] <= total;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Vector sum
  // ---------------------------------------------------------------------------
  logic [VECTOR_W-1:0] vector_sum_q;
  logic                vector_valid_q;

  always_ff @(posedge clk) begin
    logic [VECTOR_W-1:0] total;
    total = '0;
    for (int group = 0; group < GROUPS; group++) begin
      total += VECTOR_W'(group_sum_q[group]);
    end
    vector_sum_q <= total;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vector_valid_q <= 1'b0;
    end else begin
      vector_valid_q <= group_valid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Window accumulation
  // ---------------------------------------------------------------------------
  // Every setting of a window is taken in the cycle its first vector reaches
  // the accumulator and held in window_cfg_q until the window is judged. The
  // next window can open in the cycle after a last vector and overwrite the
  // snapshot, so the counts are carried one stage further with the class.
  logic     [WINDOW_LOG2_MAX-1:0] position;
  los_cfg_t                       window_cfg_q;
  los_cfg_t                       window_cfg;
  logic     [       WINDOW_W-1:0] accumulator;
  logic                           window_last;

  logic     [       WINDOW_W-1:0] window_sum_q;
  logic                           window_done_q;

  assign window_cfg  = position == '0 ? cfg : window_cfg_q;
  assign window_last = position == WINDOW_LOG2_MAX'((1 << window_cfg.win_log2) - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position      <= '0;
      window_cfg_q  <= '0;
      accumulator   <= '0;
      window_done_q <= 1'b0;
    end else begin
      window_done_q <= vector_valid_q && window_last;
      if (vector_valid_q) begin
        window_cfg_q <= window_cfg;
        if (window_last) begin
          position    <= '0;
          accumulator <= '0;
        end else begin
          position    <= position + 1'b1;
          accumulator <= accumulator + WINDOW_W'(vector_sum_q);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    window_sum_q <= accumulator + WINDOW_W'(vector_sum_q);
  end

  // ---------------------------------------------------------------------------
  // Window measure and classification
  // ---------------------------------------------------------------------------
  logic [   WINDOW_W-1:0] measure;
  logic                   low_q;
  logic                   high_q;
  logic                   class_done_q;
  logic [LOS_COUNT_W-1:0] assert_count_q;
  logic [LOS_COUNT_W-1:0] release_count_q;

  assign measure = window_sum_q >> (POSITION_LOG2 + 32'(window_cfg_q.win_log2));

  always_ff @(posedge clk) begin
    low_q           <= measure < WINDOW_W'(window_cfg_q.low);
    high_q          <= measure >= WINDOW_W'(window_cfg_q.high);
    assert_count_q  <= window_cfg_q.assert_count;
    release_count_q <= window_cfg_q.release_count;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_done_q <= 1'b0;
    end else begin
      class_done_q <= window_done_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Consecutive window runs and LOS state
  // ---------------------------------------------------------------------------
  // A count of 0 acts as 1. Runs saturate at their maximum.
  logic [LOS_COUNT_W-1:0] low_run;
  logic [LOS_COUNT_W-1:0] high_run;
  logic [LOS_COUNT_W-1:0] low_run_next;
  logic [LOS_COUNT_W-1:0] high_run_next;
  logic [LOS_COUNT_W-1:0] assert_count;
  logic [LOS_COUNT_W-1:0] release_count;

  localparam logic [LOS_COUNT_W-1:0] RUN_MAX = '1;

  assign assert_count  = assert_count_q == '0 ? LOS_COUNT_W'(1) : assert_count_q;
  assign release_count = release_count_q == '0 ? LOS_COUNT_W'(1) : release_count_q;
  assign low_run_next  = !low_q ? '0 : (low_run == RUN_MAX ? RUN_MAX : low_run + 1'b1);
  assign high_run_next = !high_q ? '0 : (high_run == RUN_MAX ? RUN_MAX : high_run + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_run  <= '0;
      high_run <= '0;
      los      <= 1'b1;
    end else if (class_done_q) begin
      low_run  <= low_run_next;
      high_run <= high_run_next;
      if (!los && low_run_next >= assert_count) begin
        los <= 1'b1;
      end else if (los && high_run_next >= release_count) begin
        los <= 1'b0;
      end
    end
  end

endmodule
