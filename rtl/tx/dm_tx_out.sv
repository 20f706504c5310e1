// =============================================================================
// dm_tx_out.sv : DAC output register with squelch
// =============================================================================

module dm_tx_out
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input  logic                   clk,
    input  logic                   rst_n,
           dm_tx_csr_if.out        csr,
           dm_tx_code_if.snk       code,
    output logic [DAC_W*LANES-1:0] dac_code
);

  logic load;

  assign load = csr.run && code.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dac_code <= '0;
    end else begin
      dac_code <= load ? code.code : '0;
    end
  end

endmodule
