// =============================================================================
// dm_adapt_window.sv : FFE input window of the adapted position
// =============================================================================

module dm_adapt_window
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   valid,
    input  logic [        LANES-1:0][SAMPLE_W-1:0] sample,
    input  logic [$clog2(LANES)-1:0]               position,
    input  logic [     CURSOR_W-1:0]               cursor,
    output logic [         TAPS-1:0][SAMPLE_W-1:0] window
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int POSITION_W = $clog2(LANES);
  localparam int REACH = TAPS - 1;
  localparam int REGION = 2 * REACH + 1;
  localparam int EXTENDED = LANES + REACH;
  localparam int SOURCE = REGION + (1 << POSITION_W) - 1;
  localparam int HEAD_W = $clog2(REACH + 1);
  localparam int HEAD_NONE = REACH;

  typedef logic [SAMPLE_W-1:0] sample_t;

  if (LANES < TAPS) begin : g_width_check
    $error("the window assumes at least TAPS positions per vector");
  end

  // ---------------------------------------------------------------------------
  // Region around the position
  // ---------------------------------------------------------------------------
  // Region entry i holds the sample of symbol LANES*v + p - REACH + i. The
  // entries that reach into vector v + 1 stay zero here and are filled from
  // the head of that vector in the next cycle.
  logic    [ LANES-1:0][SAMPLE_W-1:0] next;
  logic    [ REACH-1:0][SAMPLE_W-1:0] tail_q;
  sample_t [SOURCE-1:0]               source;
  sample_t [REGION-1:0]               region_q;
  logic    [HEAD_W-1:0]               head_shift;
  logic    [HEAD_W-1:0]               head_shift_q;

  // Invalid vectors enter as zeros, as they do in the FFE window
  assign next = valid ? sample : '0;

  always_comb begin
    source = '0;
    for (int e = 0; e < EXTENDED; e++) begin
      source[e] = (e < REACH) ? tail_q[e] : next[e-REACH];
    end
  end

  // The largest step goes first, so every level keeps only entries that a
  // later level can still reach.
  for (genvar l = 0; l <= POSITION_W; l++) begin : g_position_shift
    localparam int ENTRIES = SOURCE - (1 << POSITION_W) + (1 << (POSITION_W - l));

    sample_t [ENTRIES-1:0] level;

    if (l == 0) begin : g_source
      assign level = source;
    end else begin : g_step
      localparam int STEP = 1 << (POSITION_W - l);

      assign level = position[POSITION_W-l] ? g_position_shift[l-1].level[ENTRIES+STEP-1:STEP]
                                            : g_position_shift[l-1].level[ENTRIES-1:0];
    end
  end

  // Head sample 0 lands on region entry REGION - REACH + shift, and a shift
  // of HEAD_NONE places none of the head
  always_comb begin
    if (int'(position) >= LANES - REACH) begin
      head_shift = HEAD_W'(LANES - 1 - int'(position));
    end else begin
      head_shift = HEAD_W'(HEAD_NONE);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q       <= '0;
      region_q     <= '0;
      head_shift_q <= HEAD_W'(HEAD_NONE);
    end else begin
      tail_q       <= next[LANES-1-:REACH];
      region_q     <= g_position_shift[POSITION_W].level[REGION-1:0];
      head_shift_q <= head_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Head of the next vector
  // ---------------------------------------------------------------------------
  sample_t [ REACH-1:0] head;
  sample_t [ REACH-1:0] placed;
  sample_t [REGION-1:0] merged;

  for (genvar h = 0; h < REACH; h++) begin : g_head
    assign head[h] = valid ? sample[h] : '0;
  end

  always_comb begin
    placed = '0;
    for (int i = 0; i < REACH; i++) begin
      if (i >= int'(head_shift_q)) begin
        placed[i] = head[i-int'(head_shift_q)];
      end
    end
  end

  // Entries reached by the head are zero in the region register
  always_comb begin
    merged = region_q;
    for (int i = 0; i < REACH; i++) begin
      merged[REGION-REACH+i] = region_q[REGION-REACH+i] | placed[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Cursor shift
  // ---------------------------------------------------------------------------
  // Tap k takes region entry REACH + cursor - k.
  for (genvar b = 0; b <= CURSOR_W; b++) begin : g_cursor_shift
    localparam int ENTRIES = REGION - (1 << b) + 1;

    sample_t [ENTRIES-1:0] level;

    if (b == 0) begin : g_source
      assign level = merged;
    end else begin : g_step
      localparam int STEP = 1 << (b - 1);

      assign level = cursor[b-1] ? g_cursor_shift[b-1].level[ENTRIES+STEP-1:STEP]
                                 : g_cursor_shift[b-1].level[ENTRIES-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < TAPS; k++) begin
      window[k] <= g_cursor_shift[CURSOR_W].level[REACH-k];
    end
  end

endmodule
