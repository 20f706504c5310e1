// =============================================================================
// dm_ffe_window.sv : sample window, cursor shift and recoding
// =============================================================================

module dm_ffe_window
  import dm_pkg::*;
#(
    parameter int LANES  = LANE_WIDTH_DEFAULT,
    parameter int DIGITS = SAMPLE_W / 2,
    parameter int SPAN   = LANES + TAPS - 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   valid,
    input  logic [   LANES-1:0][SAMPLE_W-1:0]      sample,
    input  logic [CURSOR_W-1:0]                    cursor,
    output logic [    SPAN-1:0][  DIGITS-1:0]      nonzero,
    output logic [    SPAN-1:0][  DIGITS-1:0][1:0] select
);

  localparam int REACH = TAPS - 1;
  localparam int SOURCE = LANES + 2 * REACH;

  logic [ LANES-1:0][SAMPLE_W-1:0]      next;
  logic [ LANES-1:0][SAMPLE_W-1:0]      current_q;
  logic [ REACH-1:0][SAMPLE_W-1:0]      previous_q;
  logic [SOURCE-1:0][SAMPLE_W-1:0]      source;
  logic [  SPAN-1:0][  DIGITS-1:0]      nonzero_next;
  logic [  SPAN-1:0][  DIGITS-1:0][1:0] select_next;

  if (LANES < TAPS) begin : g_width_check
    $error("the window assumes at least TAPS positions per vector");
  end

  // ---------------------------------------------------------------------------
  // Vector registers
  // ---------------------------------------------------------------------------
  // Invalid vectors enter as zeros, so the first window after rst_n reaches
  // back into zero samples whatever the ingress presents.
  assign next = valid ? sample : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_q  <= '0;
      previous_q <= '0;
    end else begin
      current_q  <= next;
      previous_q <= current_q[LANES-1-:REACH];
    end
  end

  // ---------------------------------------------------------------------------
  // Cursor shift
  // ---------------------------------------------------------------------------
  // Window entry m holds the sample of symbol L*v + m - REACH + cursor, so
  // position p reads entries p to p + REACH whatever the cursor. Each level
  // shifts by one cursor bit and drops the entries no later level can reach.
  assign source = {next[REACH-1:0], current_q, previous_q};

  for (genvar b = 0; b <= CURSOR_W; b++) begin : g_shift
    localparam int ENTRIES = SOURCE - (1 << b) + 1;

    logic [ENTRIES-1:0][SAMPLE_W-1:0] level;

    if (b == 0) begin : g_source
      assign level = source;
    end else begin : g_step
      localparam int STEP = 1 << (b - 1);

      assign level = cursor[b-1] ? g_shift[b-1].level[ENTRIES+STEP-1:STEP]
                                 : g_shift[b-1].level[ENTRIES-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Booth digits
  // ---------------------------------------------------------------------------
  for (genvar m = 0; m < SPAN; m++) begin : g_recode
    dm_ffe_recode #(
        .DIGITS(DIGITS)
    ) u_recode (
        .sample (g_shift[CURSOR_W].level[m]),
        .nonzero(nonzero_next[m]),
        .select (select_next[m])
    );
  end

  always_ff @(posedge clk) begin
    nonzero <= nonzero_next;
    select  <= select_next;
  end

endmodule
