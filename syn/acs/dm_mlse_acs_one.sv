// =============================================================================
// dm_mlse_acs_one.sv : one ACS step between register banks
// =============================================================================

module dm_mlse_acs_one
  import dm_pkg::*;
#(
    parameter  int STATES  = MLSE_STATES,
    localparam int PM_W    = mlse_pm_width(STATES),
    localparam int ENTRIES = mlse_entries(STATES)
) (
    input  logic                                clk,
    input  logic [   STATES-1:0][     PM_W-1:0] pm_in,
    input  logic [   STATES-1:0]                last_in,
    input  logic [  ENTRIES-1:0][MLSE_BM_W-1:0] bm,
    input  logic [MLSE_BM_W-1:0]                margin,
    output logic [   STATES-1:0][     PM_W-1:0] pm_out,
    output logic [   STATES-1:0][    SYM_W-1:0] decision,
    output logic [   STATES-1:0]                low_margin
);

  logic [   STATES-1:0][     PM_W-1:0] pm_q;
  logic [   STATES-1:0]                last_q;
  logic [  ENTRIES-1:0][MLSE_BM_W-1:0] bm_q;
  logic [MLSE_BM_W-1:0]                margin_q;
  logic [   STATES-1:0][     PM_W-1:0] pm_next;
  logic [   STATES-1:0][    SYM_W-1:0] decision_next;
  logic [   STATES-1:0]                low_margin_next;

  always_ff @(posedge clk) begin
    pm_q       <= pm_in;
    last_q     <= last_in;
    bm_q       <= bm;
    margin_q   <= margin;
    pm_out     <= pm_next;
    decision   <= decision_next;
    low_margin <= low_margin_next;
  end

  dm_mlse_acs #(
      .STATES(STATES)
  ) u_step (
      .pm_in     (pm_q),
      .last_in   (last_q),
      .bm        (bm_q),
      .margin    (margin_q),
      .pm_out    (pm_next),
      .decision  (decision_next),
      .low_margin(low_margin_next)
  );

endmodule
