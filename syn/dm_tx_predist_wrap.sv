// =============================================================================
// dm_tx_predist_wrap.sv : flat-port wrapper of the transmit predistortion
// =============================================================================

module dm_tx_predist_wrap
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          csr_run,
    input  pd_table_t                     csr_pd_table,
    input  logic                          y_valid,
    input  logic [LANES-1:0][TX_Y_W-1:0]  y_y,
    output logic                          code_valid,
    output logic [LANES-1:0][ DAC_W-1:0]  code_code
);

  dm_tx_csr_if csr ();
  dm_tx_y_if #(.LANES(LANES)) filtered ();
  dm_tx_code_if #(.LANES(LANES)) codes ();

  assign csr.run        = csr_run;
  assign csr.pd_table   = csr_pd_table;

  assign filtered.valid = y_valid;
  assign filtered.y     = y_y;

  dm_tx_predist #(
      .LANES(LANES)
  ) u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .y    (filtered),
      .code (codes)
  );

  assign code_valid = codes.valid;
  assign code_code  = codes.code;

endmodule
