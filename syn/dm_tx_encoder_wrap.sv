// =============================================================================
// dm_tx_encoder_wrap.sv : flat-port wrapper of the transmit encoder
// =============================================================================

module dm_tx_encoder_wrap
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         csr_run,
    input  logic [     TX_PATTERN_W-1:0] csr_pattern,
    input  logic [       PRBS_ORDER-1:0] csr_seed,
    input  logic                         slot_valid,
    input  logic                         slot_fill,
    input  tx_source_e                   slot_source,
    input  logic                         slot_precode,
    input  logic [          2*LANES-1:0] slot_data,
    output logic                         sym_valid,
    output logic [LANES-1:0][SYM_W-1:0]  sym_sym
);

  dm_tx_csr_if csr ();
  dm_tx_slot_if #(.LANES(LANES)) slot ();
  dm_tx_sym_if #(.LANES(LANES)) symbols ();

  assign csr.run      = csr_run;
  assign csr.pattern  = csr_pattern;
  assign csr.seed     = csr_seed;

  assign slot.valid   = slot_valid;
  assign slot.fill    = slot_fill;
  assign slot.source  = slot_source;
  assign slot.precode = slot_precode;
  assign slot.data    = slot_data;

  dm_tx_encoder #(
      .LANES(LANES)
  ) u_unit (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .slot (slot),
      .sym  (symbols)
  );

  assign sym_valid = symbols.valid;
  assign sym_sym   = symbols.sym;

endmodule
