// =============================================================================
// dm_tx_predist.sv : piecewise-linear DAC predistortion
// =============================================================================

module dm_tx_predist
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input logic               clk,
    input logic               rst_n,
          dm_tx_csr_if.predist csr,
          dm_tx_y_if.snk       y,
          dm_tx_code_if.src    code
);

  localparam int STEP_W = PD_CODE_W + 1;
  localparam int GROUP  = 32;
  localparam int GROUPS = (LANES + GROUP - 1) / GROUP;

  // y of slot v arrives in v + 10 and the code leaves in v + 13
  localparam int STAGES = TX_LATENCY - 1 - TX_PD_COMMIT_LAG;

  logic [     STAGES-1:0]                 valid_q;
  logic [PD_SEGMENTS-1:0][PD_CODE_W-1:0]  base;
  logic [PD_SEGMENTS-1:0][   STEP_W-1:0]  step;

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n || !csr.run) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], y.valid};
    end
  end

  assign code.valid = valid_q[STAGES-1];

  // ---------------------------------------------------------------------------
  // Segment steps
  // ---------------------------------------------------------------------------
  // The steps are formed once from the active table in the cycle y arrives,
  // and every position of the slot uses that table.
  for (genvar i = 0; i < PD_SEGMENTS; i++) begin : g_segment
    assign base[i] = csr.pd_table[i];
    assign step[i] = STEP_W'(signed'(csr.pd_table[i+1])) - STEP_W'(signed'(csr.pd_table[i]));
  end

  // ---------------------------------------------------------------------------
  // Position groups
  // ---------------------------------------------------------------------------
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int FIRST = g * GROUP;
    localparam int COUNT = LANES - FIRST < GROUP ? LANES - FIRST : GROUP;

    dm_tx_predist_group #(
        .POSITIONS(COUNT),
        .STEP_W   (STEP_W)
    ) u_group (
        .clk (clk),
        .y   (y.y[FIRST+:COUNT]),
        .base(base),
        .step(step),
        .code(code.code[FIRST+:COUNT])
    );
  end

endmodule
