// =============================================================================
// dm_mlse_acs_wrap.sv : register wrapper timing one ACS step
// =============================================================================

module dm_mlse_acs_wrap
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

  logic [   STATES-1:0][     PM_W-1:0] pm_in_q;
  logic [   STATES-1:0]                last_in_q;
  logic [  ENTRIES-1:0][MLSE_BM_W-1:0] bm_q;
  logic [MLSE_BM_W-1:0]                margin_q;
  logic [   STATES-1:0][     PM_W-1:0] pm_out_d;
  logic [   STATES-1:0][    SYM_W-1:0] decision_d;
  logic [   STATES-1:0]                low_margin_d;

  // Launch registers
  always_ff @(posedge clk) begin
    pm_in_q   <= pm_in;
    last_in_q <= last_in;
    bm_q      <= bm;
    margin_q  <= margin;
  end

  dm_mlse_acs #(
      .STATES(STATES)
  ) u_acs (
      .pm_in     (pm_in_q),
      .last_in   (last_in_q),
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
