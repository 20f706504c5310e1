// =============================================================================
// dm_clock_gate.sv : latch-based clock gate wrapper
// =============================================================================

module dm_clock_gate (
    input  logic clk,
    input  logic en,
    input  logic test_en,
    output logic clk_gated
);

`ifdef DM_ASAP7_MACROS
  // Placed by hand because the platform keeps ICG cells out of mapping
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(clk_gated)
  );
`else
  // Enable latched while the clock is low, so the gated clock never glitches
  logic en_latched;

  always_latch begin
    if (!clk) begin
      en_latched = en | test_en;
    end
  end

  assign clk_gated = clk & en_latched;
`endif

endmodule
