// =============================================================================
// eq_tx_encoder_top.sv : flat-port harness of the transmit encoder for eqy
// =============================================================================

module eq_tx_encoder_top
  import dm_tx_pkg::*;
#(
    parameter int LANES = 32
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         run,
    input  logic [   TX_PATTERN_W-1:0]   pattern,
    input  logic [     PRBS_ORDER-1:0]   seed,
    input  logic                         slot_valid,
    input  logic                         slot_fill,
    input  tx_source_e                   slot_source,
    input  logic                         slot_precode,
    input  logic [        2*LANES-1:0]   slot_data,
    output logic                         sym_valid,
    output logic [LANES-1:0][SYM_W-1:0]  sym
);

  dm_tx_csr_if csr ();
  dm_tx_slot_if #(.LANES(LANES)) slot ();
  dm_tx_sym_if #(.LANES(LANES)) symbols ();

  assign csr.run      = run;
  assign csr.pattern  = pattern;
  assign csr.seed     = seed;
  assign slot.valid   = slot_valid;
  assign slot.fill    = slot_fill;
  assign slot.source  = slot_source;
  assign slot.precode = slot_precode;
  assign slot.data    = slot_data;

  dm_tx_encoder #(
      .LANES(LANES)
  ) u_encoder (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .slot (slot),
      .sym  (symbols)
  );

  // Symbols of an invalid slot are shown as 0, because the FFE takes every
  // symbol of a slot that carries no vector as level 0
  assign sym_valid = symbols.valid;
  assign sym       = symbols.valid ? symbols.sym : '0;

endmodule
