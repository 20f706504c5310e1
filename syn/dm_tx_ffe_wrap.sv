// =============================================================================
// dm_tx_ffe_wrap.sv : flat-port wrapper of the transmit FFE
// =============================================================================

module dm_tx_ffe_wrap
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          csr_run,
    input  tx_ffe_set_t                   csr_ffe_set,
    input  logic                          sym_valid,
    input  logic [LANES-1:0][ SYM_W-1:0]  sym_sym,
    output logic                          y_valid,
    output logic [LANES-1:0][TX_Y_W-1:0]  y_y
);

  dm_tx_csr_if csr ();
  dm_tx_sym_if #(.LANES(LANES)) symbols ();
  dm_tx_y_if #(.LANES(LANES)) filtered ();

  assign csr.run       = csr_run;
  assign csr.ffe_set   = csr_ffe_set;

  assign symbols.valid = sym_valid;
  assign symbols.sym   = sym_sym;

  dm_tx_ffe #(
      .LANES(LANES)
  ) u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .sym  (symbols),
      .y    (filtered)
  );

  assign y_valid = filtered.valid;
  assign y_y     = filtered.y;

endmodule
