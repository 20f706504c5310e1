// =============================================================================
// dm_tx_out_wrap.sv : flat-port wrapper of the DAC output register
// =============================================================================

module dm_tx_out_wrap
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              csr_run,
    input  logic                              code_valid,
    input  logic [      LANES-1:0][DAC_W-1:0] code_code,
    output logic [DAC_W*LANES-1:0]            dac_code
);

  dm_tx_csr_if csr ();
  dm_tx_code_if #(.LANES(LANES)) codes ();

  assign csr.run    = csr_run;
  assign codes.valid = code_valid;
  assign codes.code  = code_code;

  dm_tx_out #(
      .LANES(LANES)
  ) u_unit (
      .clk     (clk),
      .rst_n   (rst_n),
      .csr     (csr),
      .code    (codes),
      .dac_code(dac_code)
  );

endmodule
