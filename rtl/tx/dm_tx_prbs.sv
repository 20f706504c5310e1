// =============================================================================
// dm_tx_prbs.sv : PRBS31 generator, one vector per step
// =============================================================================

module dm_tx_prbs
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  step,
    input  logic                  load,
    input  logic [PRBS_ORDER-1:0] seed,
    output logic [   2*LANES-1:0] bits
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int ORDER = PRBS_ORDER;
  localparam int TAP = PRBS_TAP;
  localparam int BITS = 2 * LANES;

  if (BITS < ORDER) begin : g_bad_width
    $error("dm_tx_prbs needs at least %0d bits per step", ORDER);
  end

  typedef logic [ORDER-1:0] state_t;

  // ---------------------------------------------------------------------------
  // Sequence arithmetic
  // ---------------------------------------------------------------------------
  // A state holds the last ORDER bits sent, oldest in bit 0, which is the
  // layout of PRBS_SEED. Bit t of the sequence after a state is a fixed XOR
  // of state bits, and the table lists it for the step and the next state.
  function automatic logic [BITS+ORDER-1:0][ORDER-1:0] sequence_masks();
    logic [BITS+ORDER-1:0][ORDER-1:0] masks;
    for (int t = 0; t < BITS + ORDER; t++) begin
      if (t < ORDER) begin
        masks[t] = state_t'(1) << t;
      end else begin
        masks[t] = masks[t-ORDER] ^ masks[t-TAP];
      end
    end
    return masks;
  endfunction

  localparam logic [BITS+ORDER-1:0][ORDER-1:0] MASKS = sequence_masks();

  // ---------------------------------------------------------------------------
  // Step
  // ---------------------------------------------------------------------------
  state_t state;
  state_t start;
  state_t next;

  assign start = load ? seed : state;

  always_comb begin
    for (int i = 0; i < BITS; i++) begin
      bits[i] = ^(MASKS[ORDER+i] & start);
    end
    for (int j = 0; j < ORDER; j++) begin
      next[j] = ^(MASKS[BITS+j] & start);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '0;
    end else if (step) begin
      state <= next;
    end
  end

endmodule
