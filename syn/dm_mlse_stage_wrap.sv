// =============================================================================
// dm_mlse_stage_wrap.sv : register wrapper timing one MLSE stage
// =============================================================================

module dm_mlse_stage_wrap
  import dm_pkg::*;
#(
    parameter  int STATES  = MLSE_STATES,
    localparam int STEPS   = 2,
    localparam int PM_W    = mlse_pm_width(STATES),
    localparam int ENTRIES = mlse_entries(STATES)
) (
    input  logic                                            clk,
    input  logic [        STEPS-1:0][   Y_W-1:0]            y,
    input  logic [      ENTRIES-1:0][   Y_W-1:0]            table_y,
    input  logic [ MLSE_SHIFT_W-1:0]                        shift,
    input  logic [MLSE_MARGIN_W-1:0]                        margin,
    input  logic [       STATES-1:0][  PM_W-1:0]            pm_in,
    input  logic [       STATES-1:0]                        last_in,
    output logic [       STATES-1:0][  PM_W-1:0]            pm,
    output logic [       STATES-1:0]                        last,
    output logic [        STEPS-1:0][STATES-1:0][SYM_W-1:0] decision,
    output logic [        STEPS-1:0][STATES-1:0]            low_margin
);

  logic [        STEPS-1:0][   Y_W-1:0]            y_q;
  logic [      ENTRIES-1:0][   Y_W-1:0]            table_y_q;
  logic [ MLSE_SHIFT_W-1:0]                        shift_q;
  logic [MLSE_MARGIN_W-1:0]                        margin_q;
  logic [       STATES-1:0][  PM_W-1:0]            pm_in_q;
  logic [       STATES-1:0]                        last_in_q;
  logic [        STEPS-1:0][STATES-1:0][SYM_W-1:0] decision_d;
  logic [        STEPS-1:0][STATES-1:0]            low_margin_d;

  // Launch registers
  always_ff @(posedge clk) begin
    y_q       <= y;
    table_y_q <= table_y;
    shift_q   <= shift;
    margin_q  <= margin;
    pm_in_q   <= pm_in;
    last_in_q <= last_in;
  end

  // The stages behind the front one, 31 of the 32, have no load enable and
  // share one netlist, so that variant is the one laid out. The survivor bits
  // (last_in, last) carry data only in the eight-state build, and the
  // four-state stage leaves them unloaded and tied low.
  dm_mlse_stage #(
      .STATES(STATES),
      .FRONT (1'b0)
  ) u_stage (
      .clk       (clk),
      .load      (1'b1),
      .y         (y_q),
      .table_y   (table_y_q),
      .shift     (shift_q),
      .margin    (margin_q),
      .pm_in     (pm_in_q),
      .last_in   (last_in_q),
      .pm        (pm),
      .last      (last),
      .decision  (decision_d),
      .low_margin(low_margin_d)
  );

  // Capture registers, the path metric and survivor bits leaving from the stage registers
  always_ff @(posedge clk) begin
    decision   <= decision_d;
    low_margin <= low_margin_d;
  end

endmodule
