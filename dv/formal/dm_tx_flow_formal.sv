// =============================================================================
// dm_tx_flow_formal.sv : symbol vectors through the filters to the DAC
// =============================================================================

module dm_tx_flow_formal
  import dm_tx_pkg::*;
#(
    parameter int LANES = 32
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        run,
    input logic                        sym_valid,
    input logic [LANES-1:0][SYM_W-1:0] sym,
    input tx_ffe_set_t                 ffe_set,
    input pd_table_t                   pd_table
);

  localparam int SYM_AT  = 5;
  localparam int Y_AT    = 10;
  localparam int CODE_AT = 13;
  localparam int DEPTH   = TX_LATENCY - SYM_AT;

  // ---------------------------------------------------------------------------
  // Units after the encoder
  // ---------------------------------------------------------------------------
  dm_tx_csr_if csr ();
  dm_tx_sym_if #(.LANES(LANES)) symbols ();
  dm_tx_y_if #(.LANES(LANES)) filtered ();
  dm_tx_code_if #(.LANES(LANES)) codes ();

  logic [DAC_W*LANES-1:0] dac_code;

  dm_tx_ffe #(
      .LANES(LANES)
  ) u_ffe (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .sym  (symbols),
      .y    (filtered)
  );

  dm_tx_predist #(
      .LANES(LANES)
  ) u_predist (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .y    (filtered),
      .code (codes)
  );

  dm_tx_out #(
      .LANES(LANES)
  ) u_out (
      .clk     (clk),
      .rst_n   (rst_n),
      .csr     (csr),
      .code    (codes),
      .dac_code(dac_code)
  );

  assign csr.run       = run;
  assign csr.ffe_set   = ffe_set;
  assign csr.pd_table  = pd_table;
  assign symbols.valid = sym_valid;
  assign symbols.sym   = sym;

  // ---------------------------------------------------------------------------
  // Inputs as the encoder gives them
  // ---------------------------------------------------------------------------
  logic       up_q = 1'b0;
  logic [3:0] streak_q;

  always_ff @(posedge clk) begin
    up_q <= 1'b1;
    if (!run) begin
      streak_q <= '0;
    end else if (streak_q != '1) begin
      streak_q <= streak_q + 1'b1;
    end
  end

  always_comb begin
    if (!up_q) begin
      assume (!rst_n);
    end
    if (!rst_n) begin
      assume (!run);
    end
    if (sym_valid) begin
      assume (int'(streak_q) >= SYM_AT);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference valid bits
  // ---------------------------------------------------------------------------
  // Bit i is the symbol vector of i + 1 cycles back, cleared by every cycle
  // from then on in which the lane did not run
  logic [DEPTH-1:0]        flight_q;
  logic [DAC_W*LANES-1:0]  code_q;
  logic                    load_q;

  always_ff @(posedge clk) begin
    flight_q <= {flight_q[DEPTH-2:0], sym_valid} & {DEPTH{run}};
    code_q   <= codes.code;
    load_q   <= run && codes.valid;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (up_q) begin

      // Fixed latency, no vector dropped or repeated
      assert (filtered.valid == flight_q[Y_AT-SYM_AT-1]);
      assert (codes.valid == flight_q[CODE_AT-SYM_AT-1]);

      // The DAC shows the codes of a valid vector and 0 otherwise
      assert (dac_code == (load_q ? code_q : '0));
    end
  end

endmodule
