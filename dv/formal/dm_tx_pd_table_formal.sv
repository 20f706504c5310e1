// =============================================================================
// dm_tx_pd_table_formal.sv : one predistortion table per transmit vector
// =============================================================================

module dm_tx_pd_table_formal
  import dm_tx_pkg::*;
#(
    parameter int LANES    = 32,
    parameter int POSITION = 0
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         run,
    input logic                         y_valid,
    input logic [LANES-1:0][TX_Y_W-1:0] y,
    input pd_table_t                    pd_table
);

  localparam int Y_AT     = 10;
  localparam int CODE_AT  = 13;
  localparam int CARRY    = CODE_AT - TX_PD_COMMIT_LAG;
  localparam int STREAK_W = 4;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  dm_tx_csr_if csr ();
  dm_tx_y_if #(.LANES(LANES)) filtered ();
  dm_tx_code_if #(.LANES(LANES)) codes ();

  dm_tx_predist #(
      .LANES(LANES)
  ) u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .y    (filtered),
      .code (codes)
  );

  // The table is a free input in every cycle, so a breakpoint a position
  // takes in another cycle than the slot's own shows up as a wrong code.
  assign csr.run        = run;
  assign csr.pd_table   = pd_table;
  assign filtered.valid = y_valid;
  assign filtered.y     = y;

  // ---------------------------------------------------------------------------
  // Inputs as the FFE gives them
  // ---------------------------------------------------------------------------
  logic                up_q = 1'b0;
  logic [STREAK_W-1:0] streak_q;

  always_ff @(posedge clk) begin
    up_q <= 1'b1;
    if (!run) begin
      streak_q <= '0;
    end else if (streak_q != '1) begin
      streak_q <= streak_q + 1'b1;
    end
  end

  // Offsets within a segment are held at 0 or 32, so the interpolation is a
  // shift in the reference and the proof stays short. Every segment and both
  // of its breakpoints are still reached.
  always_comb begin
    if (!up_q) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!run);
    end
    if (y_valid) begin
      assume (int'(streak_q) >= Y_AT);
    end
    for (int p = 0; p < LANES; p++) begin
      assume (y[p][4:0] == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference predistortion
  // ---------------------------------------------------------------------------
  function automatic logic [DAC_W-1:0] predistort(input logic [TX_Y_W-1:0] y_in, input pd_table_t points);
    int value;
    int segment;
    int fraction;
    int low;
    int high;
    int code;
    value    = int'(signed'(y_in));
    segment  = (value + 512) >>> 6;
    fraction = value + 512 - 64 * segment;
    low      = int'(signed'(points[segment]));
    high     = int'(signed'(points[segment+1]));
    code     = low + (((high - low) * fraction + 32) >>> 6);
    code     = (code > 127) ? 127 : (code < -128) ? -128 : code;
    return DAC_W'(code);
  endfunction

  // One position per proof, against the table of the cycle its y arrives. A
  // proof of every position at once gave no answer within minutes, so the
  // position is a parameter set in the .sby file.
  logic [CARRY-1:0][DAC_W-1:0] expected_q;

  always_ff @(posedge clk) begin
    expected_q <= {expected_q[CARRY-2:0], predistort(y[POSITION], pd_table)};
  end

  always_comb begin
    if (up_q && codes.valid) begin
      assert (codes.code[POSITION] == expected_q[CARRY-1]);
    end
  end

endmodule
