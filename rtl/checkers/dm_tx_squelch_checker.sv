// =============================================================================
// dm_tx_squelch_checker.sv : DAC output register and squelch assertions
// =============================================================================

module dm_tx_squelch_checker
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             run,
    input logic                             code_valid,
    input logic [      LANES-1:0][DAC_W-1:0] code,
    input logic [DAC_W*LANES-1:0]            dac_code
);

  // Checks start after the first cycle with rst_n low, because the state
  // before it is the random initial state. The flag itself starts at 0.
  logic checking;

  initial begin
    checking = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      checking <= 1'b1;
    end
  end

  logic load;

  assign load = run && code_valid;

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  a_squelch :
  assert property (disable iff (!checking) !load |=> dac_code == '0)
  else $error("nonzero DAC code for a slot that was not valid");

  a_code_registered :
  assert property (disable iff (!checking) load |=> dac_code == $past(code))
  else $error("DAC code differs from the predistorted code");

  a_dac_known :
  assert property (disable iff (!checking) !$isunknown(dac_code))
  else $error("unknown bit on dac_code");

  a_code_known :
  assert property (disable iff (!checking) load |-> !$isunknown(code));

endmodule
