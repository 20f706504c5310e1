// =============================================================================
// dm_tx_predist_position.sv : segment lookup and interpolation of one position
// =============================================================================

module dm_tx_predist_position
  import dm_tx_pkg::*;
#(
    parameter int STEP_W = PD_CODE_W + 1
) (
    input  logic                                   clk,
    input  logic [TX_Y_W-1:0]                      y,
    input  logic [PD_SEGMENTS-1:0][PD_CODE_W-1:0]  base,
    input  logic [PD_SEGMENTS-1:0][   STEP_W-1:0]  step,
    output logic [ DAC_W-1:0]                      code
);

  localparam int PRODUCT_W = STEP_W + PD_FRAC_W;
  localparam int OFFSET_W  = PRODUCT_W - PD_FRAC_W;
  localparam int TOTAL_W   = (OFFSET_W > PD_CODE_W ? OFFSET_W : PD_CODE_W) + 1;
  localparam int EXCESS_W  = TOTAL_W - DAC_W + 1;
  localparam logic [PRODUCT_W-1:0] HALF = PRODUCT_W'(1 << (PD_FRAC_W - 1));

  logic [PD_INDEX_W-1:0]  segment_q;
  logic [ PD_FRAC_W-1:0]  fraction_q;
  logic [ PD_CODE_W-1:0]  base_q;
  logic [ PRODUCT_W-1:0]  product_q;
  logic [  OFFSET_W-1:0]  offset;
  logic [   TOTAL_W-1:0]  total;
  logic [   EXCESS_W-1:0] excess;
  logic [     DAC_W-1:0]  code_next;

  // ---------------------------------------------------------------------------
  // Segment and offset
  // ---------------------------------------------------------------------------
  // Segment (y + 512) >> 6 is the top bits of y with the sign inverted.
  always_ff @(posedge clk) begin
    segment_q  <= {!y[TX_Y_W-1], y[TX_Y_W-2-:PD_INDEX_W-1]};
    fraction_q <= y[PD_FRAC_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Lookup and multiply
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    base_q    <= base[segment_q];
    product_q <= PRODUCT_W'(signed'(step[segment_q]) * signed'({1'b0, fraction_q}));
  end

  // ---------------------------------------------------------------------------
  // Round, add and saturate
  // ---------------------------------------------------------------------------
  assign offset = OFFSET_W'(signed'(product_q + HALF) >>> PD_FRAC_W);
  assign total  = TOTAL_W'(signed'(offset)) + TOTAL_W'(signed'(base_q));
  assign excess = total[TOTAL_W-1-:EXCESS_W];

  always_comb begin
    if (excess == '0 || excess == '1) begin
      code_next = total[DAC_W-1:0];
    end else if (total[TOTAL_W-1]) begin
      code_next = {1'b1, {(DAC_W - 1) {1'b0}}};
    end else begin
      code_next = {1'b0, {(DAC_W - 1) {1'b1}}};
    end
  end

  always_ff @(posedge clk) begin
    code <= code_next;
  end

endmodule
