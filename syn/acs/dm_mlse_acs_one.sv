// =============================================================================
// dm_mlse_acs_one.sv : one ACS step between register banks
// =============================================================================

module dm_mlse_acs_one
  import dm_pkg::*;
(
    input  logic                                                   clk,
    input  logic [MLSE_STATES-1:0][  MLSE_PM_W-1:0]                pm_in,
    input  logic [MLSE_STATES-1:0][MLSE_STATES-1:0][MLSE_BM_W-1:0] bm,
    input  logic [  MLSE_BM_W-1:0]                                 margin,
    output logic [MLSE_STATES-1:0][  MLSE_PM_W-1:0]                pm_out,
    output logic [MLSE_STATES-1:0][      SYM_W-1:0]                decision,
    output logic [MLSE_STATES-1:0]                                 low_margin
);

  logic [MLSE_STATES-1:0][  MLSE_PM_W-1:0]                pm_q;
  logic [MLSE_STATES-1:0][MLSE_STATES-1:0][MLSE_BM_W-1:0] bm_q;
  logic [  MLSE_BM_W-1:0]                                 margin_q;
  logic [MLSE_STATES-1:0][  MLSE_PM_W-1:0]                pm_next;
  logic [MLSE_STATES-1:0][      SYM_W-1:0]                decision_next;
  logic [MLSE_STATES-1:0]                                 low_margin_next;

  always_ff @(posedge clk) begin
    pm_q       <= pm_in;
    bm_q       <= bm;
    margin_q   <= margin;
    pm_out     <= pm_next;
    decision   <= decision_next;
    low_margin <= low_margin_next;
  end

  dm_mlse_acs u_step (
      .pm_in     (pm_q),
      .bm        (bm_q),
      .margin    (margin_q),
      .pm_out    (pm_next),
      .decision  (decision_next),
      .low_margin(low_margin_next)
  );

endmodule
