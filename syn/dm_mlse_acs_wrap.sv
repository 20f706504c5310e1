// =============================================================================
// dm_mlse_acs_wrap.sv : register wrapper timing one ACS step
// =============================================================================

module dm_mlse_acs_wrap
  import dm_pkg::*;
(
    input  logic                                                 clk,
    input  logic [MLSE_STATES-1:0][              MLSE_PM_W-1:0] pm_in,
    input  logic [MLSE_STATES-1:0][MLSE_STATES-1:0][MLSE_BM_W-1:0] bm,
    input  logic [MLSE_BM_W-1:0]                                 margin,
    output logic [MLSE_STATES-1:0][              MLSE_PM_W-1:0] pm_out,
    output logic [MLSE_STATES-1:0][                  SYM_W-1:0] decision,
    output logic [MLSE_STATES-1:0]                               low_margin
);

  logic [MLSE_STATES-1:0][MLSE_PM_W-1:0]                  pm_in_q;
  logic [MLSE_STATES-1:0][MLSE_STATES-1:0][MLSE_BM_W-1:0] bm_q;
  logic [MLSE_BM_W-1:0]                                   margin_q;
  logic [MLSE_STATES-1:0][MLSE_PM_W-1:0]                  pm_out_d;
  logic [MLSE_STATES-1:0][SYM_W-1:0]                      decision_d;
  logic [MLSE_STATES-1:0]                                 low_margin_d;

  // Launch registers
  always_ff @(posedge clk) begin
    pm_in_q  <= pm_in;
    bm_q     <= bm;
    margin_q <= margin;
  end

  dm_mlse_acs u_acs (
      .pm_in     (pm_in_q),
      .bm        (bm_q),
      .margin    (margin_q),
      .pm_out    (pm_out_d),
      .decision  (decision_d),
      .low_margin(low_margin_d)
  );

  // Capture registers
  always_ff @(posedge clk) begin
    pm_out     <= pm_out_d;
    decision   <= decision_d;
    low_margin <= low_margin_d;
  end

endmodule
