// =============================================================================
// dm_tx_ffe_window.sv : symbol window, cursor shift and level decode
// =============================================================================

module dm_tx_ffe_window
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT,
    parameter int SPAN  = LANES + TX_TAPS - 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         valid,
    input  logic [LANES-1:0][SYM_W-1:0]  sym,
    input  logic [TX_CURSOR_W-1:0]       cursor,
    output logic [ SPAN-1:0]             nonzero,
    output logic [ SPAN-1:0]             negative,
    output logic [ SPAN-1:0]             triple
);

  localparam int REACH   = TX_TAPS - 1;
  localparam int SOURCE  = LANES + 2 * REACH;
  localparam int ENTRY_W = SYM_W + 1;  // {present, symbol}

  logic [ LANES-1:0][  SYM_W-1:0] current_q;
  logic                           current_valid_q;
  logic [ REACH-1:0][  SYM_W-1:0] previous_q;
  logic                           previous_valid_q;
  logic [SOURCE-1:0][ENTRY_W-1:0] source;
  logic [  SPAN-1:0]              nonzero_next;
  logic [  SPAN-1:0]              negative_next;
  logic [  SPAN-1:0]              triple_next;

  if (LANES < TX_TAPS) begin : g_width_check
    $error("the window assumes at least TX_TAPS positions per slot");
  end

  // ---------------------------------------------------------------------------
  // Slot registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    current_q  <= sym;
    previous_q <= current_q[LANES-1-:REACH];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_valid_q  <= 1'b0;
      previous_valid_q <= 1'b0;
    end else begin
      current_valid_q  <= valid;
      previous_valid_q <= current_valid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Cursor shift
  // ---------------------------------------------------------------------------
  // Source entry j holds symbol L*v + j - REACH of slot v and its neighbours.
  // After the shift, entry m holds symbol L*v + m - REACH + cursor, so
  // position p takes tap k from entry p + REACH - k whatever the cursor.
  for (genvar j = 0; j < SOURCE; j++) begin : g_entry
    if (j < REACH) begin : g_previous
      assign source[j] = {previous_valid_q, previous_q[j]};
    end else if (j < REACH + LANES) begin : g_current
      assign source[j] = {current_valid_q, current_q[j-REACH]};
    end else begin : g_next
      assign source[j] = {valid, sym[j-REACH-LANES]};
    end
  end

  for (genvar b = 0; b <= TX_CURSOR_W; b++) begin : g_shift
    localparam int ENTRIES = SOURCE - (1 << b) + 1;

    logic [ENTRIES-1:0][ENTRY_W-1:0] level;

    if (b == 0) begin : g_source
      assign level = source;
    end else begin : g_step
      localparam int STEP = 1 << (b - 1);

      assign level = cursor[b-1] ? g_shift[b-1].level[ENTRIES+STEP-1:STEP]
                                 : g_shift[b-1].level[ENTRIES-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Level decode
  // ---------------------------------------------------------------------------
  // Index 0 to 3 gives -3, -1, +1, +3, and an absent slot gives level 0.
  for (genvar m = 0; m < SPAN; m++) begin : g_decode
    logic             present;
    logic [SYM_W-1:0] index;

    assign {present, index} = g_shift[TX_CURSOR_W].level[m];
    assign nonzero_next[m]  = present;
    assign negative_next[m] = !index[1];
    assign triple_next[m]   = index[1] ~^ index[0];
  end

  always_ff @(posedge clk) begin
    nonzero  <= nonzero_next;
    negative <= negative_next;
    triple   <= triple_next;
  end

endmodule
