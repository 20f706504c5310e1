// =============================================================================
// dm_tx_valid_checker.sv : slot valid bits against the running history
// =============================================================================

module dm_tx_valid_checker
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   presetn,
    input logic                   run,
    input logic                   slot_valid,
    input logic                   sym_valid,
    input logic                   y_valid,
    input logic                   code_valid,
    input logic [DAC_W*LANES-1:0] dac_code
);

  // ---------------------------------------------------------------------------
  // Stage offsets from the slot cycle
  // ---------------------------------------------------------------------------
  localparam int SLOT_AT = 1;
  localparam int SYM_AT  = 5;
  localparam int Y_AT    = 10;
  localparam int CODE_AT = 13;

  localparam int STREAK_W = $clog2(TX_LATENCY + 1);

  localparam logic [STREAK_W-1:0] STREAK_FULL = STREAK_W'(TX_LATENCY);

  // Checks start after the first cycle with both resets seen low, because
  // the state before it is the random initial state. The flags start at 0.
  logic rst_seen;
  logic presetn_seen;
  logic checking;

  initial begin
    rst_seen     = 1'b0;
    presetn_seen = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rst_seen <= 1'b1;
    end
    if (!presetn) begin
      presetn_seen <= 1'b1;
    end
  end

  assign checking = rst_seen && presetn_seen;

  // ---------------------------------------------------------------------------
  // Running streak
  // ---------------------------------------------------------------------------
  // Consecutive running cycles up to the previous one, held at the latency
  logic [STREAK_W-1:0] streak_q;

  always_ff @(posedge clk) begin
    if (!run) begin
      streak_q <= '0;
    end else if (streak_q != STREAK_FULL) begin
      streak_q <= streak_q + 1'b1;
    end
  end

  // Slot valid bits of the last cycles, bit i from i + 1 cycles back
  logic [CODE_AT-SLOT_AT-1:0] slot_history_q;

  always_ff @(posedge clk) begin
    slot_history_q <= {slot_history_q[CODE_AT-SLOT_AT-2:0], slot_valid};
  end

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Valid bits
  // ---------------------------------------------------------------------------
  a_slot_valid :
  assert property (disable iff (!checking) slot_valid |-> int'(streak_q) >= SLOT_AT);

  a_sym_valid :
  assert property (disable iff (!checking) sym_valid |-> int'(streak_q) >= SYM_AT);

  a_y_valid :
  assert property (disable iff (!checking) y_valid |-> int'(streak_q) >= Y_AT);

  a_code_valid :
  assert property (disable iff (!checking) code_valid |-> int'(streak_q) >= CODE_AT);

  a_output_after_latency :
  assert property (disable iff (!checking) dac_code != '0 |-> streak_q == STREAK_FULL)
  else $error("DAC code before the lane had run for the full latency");

  // ---------------------------------------------------------------------------
  // Slots through the pipeline
  // ---------------------------------------------------------------------------
  // A slot on the slot interface leaves as codes exactly CODE_AT - SLOT_AT
  // cycles later while the lane keeps running, and no code vector appears
  // without its slot, so no slot is dropped or repeated on its way to the DAC.
  a_slot_reaches_code :
  assert property (disable iff (!checking)
      slot_valid ##0 run [* (CODE_AT - SLOT_AT)] |=> code_valid)
  else $error("slot lost between the stream input and the DAC");

  a_code_from_slot :
  assert property (disable iff (!checking) code_valid |-> slot_history_q[CODE_AT-SLOT_AT-1])
  else $error("code vector without a slot");

  a_sym_from_slot :
  assert property (disable iff (!checking) sym_valid |-> $past(slot_valid, SYM_AT - SLOT_AT));

  a_y_from_sym :
  assert property (disable iff (!checking) y_valid |-> $past(sym_valid, Y_AT - SYM_AT));

  a_valid_known :
  assert property (disable iff (!checking) !$isunknown({slot_valid, sym_valid, y_valid, code_valid}));

endmodule
