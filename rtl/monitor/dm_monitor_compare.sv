// =============================================================================
// dm_monitor_compare.sv : per-vector symbol comparisons and counts
// =============================================================================

module dm_monitor_compare
  import dm_pkg::*;
  import dm_monitor_pkg::*;
#(
    parameter  int LANES          = LANE_WIDTH_DEFAULT,
    localparam int VECTOR_COUNT_W = COMPARE_GROUP_W + $clog2(LANES / COMPARE_GROUP)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 early_valid,
    input  logic [         LANES-1:0][SYM_W-1:0] early_sym,
    input  logic                                 late_valid,
    input  logic                                 late_mlse,
    input  logic [         LANES-1:0][SYM_W-1:0] late_sym,
    input  logic [         LANES-1:0]            late_rel,
    output logic                                 vector_seen,
    output logic                                 mlse_seen,
    output logic [VECTOR_COUNT_W-1:0]            low_rel_count,
    output logic [VECTOR_COUNT_W-1:0]            disagree_count
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  // The early tap leaves the slicer one cycle after the FFE and the late tap
  // leaves the path select one cycle after the MLSE, so a vector is
  // MLSE_LATENCY cycles apart on the two taps.
  localparam int TAP_DISTANCE = MLSE_LATENCY;
  localparam int DEPTH = 1 << $clog2(TAP_DISTANCE);
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int GROUP = COMPARE_GROUP;
  localparam int GROUPS = LANES / GROUP;
  localparam int GROUP_W = COMPARE_GROUP_W;
  localparam int KINDS = 2;
  localparam int LOW_REL = 0;
  localparam int DISAGREE = 1;

  if (LANES % GROUP != 0) begin : g_lanes_check
    $error("dm_monitor_compare needs a multiple of 32 positions");
  end

  // ---------------------------------------------------------------------------
  // Early tap delay
  // ---------------------------------------------------------------------------
  // The word read in cycle c - 1 was written TAP_DISTANCE - 1 cycles before
  // it, so it is on the read port with the late tap of the same vector.
  localparam logic [ADDR_W-1:0] READ_BACK = ADDR_W'(TAP_DISTANCE - 1);

  logic [      ADDR_W-1:0]            write_addr_q;
  logic [TAP_DISTANCE-1:0]            early_seen_q;
  logic [       LANES-1:0][SYM_W-1:0] early_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addr_q <= '0;
      early_seen_q <= '0;
    end else begin
      write_addr_q <= write_addr_q + 1'b1;
      early_seen_q <= {early_seen_q[TAP_DISTANCE-2:0], early_valid};
    end
  end

  dm_ram_1r1w #(
      .WIDTH(LANES * SYM_W),
      .DEPTH(DEPTH)
  ) u_early (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(write_addr_q),
      .wr_data(early_sym),
      .rd_en  (1'b1),
      .rd_addr(write_addr_q - READ_BACK),
      .rd_data(early_word)
  );

  // ---------------------------------------------------------------------------
  // Stage 0: per-position flags
  // ---------------------------------------------------------------------------
  logic                        mlse_compare;
  logic [KINDS-1:0][LANES-1:0] flag;
  logic                        vector_0;
  logic                        mlse_0;
  logic [KINDS-1:0][LANES-1:0] flag_0;

  assign mlse_compare  = late_valid && late_mlse && early_seen_q[TAP_DISTANCE-1];

  for (genvar p = 0; p < LANES; p++) begin : g_flag
    assign flag[LOW_REL][p]  = late_valid && !late_rel[p];
    assign flag[DISAGREE][p] = mlse_compare && (late_sym[p] != early_word[p]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vector_0 <= 1'b0;
      mlse_0   <= 1'b0;
      flag_0   <= '0;
    end else begin
      vector_0 <= late_valid;
      mlse_0   <= mlse_compare;
      flag_0   <= flag;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: count per group of 32
  // ---------------------------------------------------------------------------
  logic [KINDS-1:0][GROUPS-1:0][GROUP_W-1:0] group_count;
  logic                                      vector_1;
  logic                                      mlse_1;
  logic [KINDS-1:0][GROUPS-1:0][GROUP_W-1:0] count_1;

  for (genvar k = 0; k < KINDS; k++) begin : g_kind
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      dm_adder_tree #(
          .INPUTS(GROUP),
          .IN_W  (1)
      ) u_tree (
          .terms(flag_0[k][g*GROUP+:GROUP]),
          .sum  (group_count[k][g])
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vector_1 <= 1'b0;
      mlse_1   <= 1'b0;
      count_1  <= '0;
    end else begin
      vector_1 <= vector_0;
      mlse_1   <= mlse_0;
      count_1  <= group_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: vector totals
  // ---------------------------------------------------------------------------
  logic [KINDS-1:0][VECTOR_COUNT_W-1:0] total;
  logic [KINDS-1:0][VECTOR_COUNT_W-1:0] total_2;

  for (genvar k = 0; k < KINDS; k++) begin : g_total
    dm_adder_tree #(
        .INPUTS(GROUPS),
        .IN_W  (GROUP_W)
    ) u_tree (
        .terms(count_1[k]),
        .sum  (total[k])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vector_seen <= 1'b0;
      mlse_seen   <= 1'b0;
      total_2     <= '0;
    end else begin
      vector_seen <= vector_1;
      mlse_seen   <= mlse_1;
      total_2     <= total;
    end
  end

  assign low_rel_count  = total_2[LOW_REL];
  assign disagree_count = total_2[DISAGREE];

endmodule
