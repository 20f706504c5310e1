// =============================================================================
// dm_tx_encoder.sv : source select, Gray encode and precoding
// =============================================================================

module dm_tx_encoder
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input logic                clk,
    input logic                rst_n,
          dm_tx_csr_if.encoder csr,
          dm_tx_slot_if.snk    slot,
          dm_tx_sym_if.src     sym
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int BITS = 2 * LANES;
  localparam int LEVELS = $clog2(LANES);
  localparam int FIRST_LEVELS = (LEVELS + 1) / 2;

  if (LANES % 32 != 0 || LANES < 32) begin : g_bad_width
    $error("dm_tx_encoder needs a multiple of 32 positions");
  end

  typedef logic [LANES-1:0][SYM_W-1:0] symbols_t;

  // Kogge-Stone levels of the prefix sum mod 4, from level first up to last
  function automatic symbols_t prefix_levels(input symbols_t values, input int first,
                                             input int last);
    symbols_t sums;
    symbols_t next;
    sums = values;
    for (int level = first; level < last; level++) begin
      next = sums;
      for (int n = 1 << level; n < LANES; n++) begin
        next[n] = sums[n] + sums[n-(1<<level)];
      end
      sums = next;
    end
    return sums;
  endfunction

  // ---------------------------------------------------------------------------
  // PRBS31 period
  // ---------------------------------------------------------------------------
  logic            prbs_slot;
  logic            prbs_previous;
  logic [BITS-1:0] prbs_bits;

  assign prbs_slot = slot.valid && slot.source == TX_SOURCE_PRBS;

  // A stop always leaves the next slot without a vector, and that slot ends
  // the PRBS period, so csr.run is not needed here.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prbs_previous <= 1'b0;
    end else begin
      prbs_previous <= prbs_slot;
    end
  end

  dm_tx_prbs #(
      .LANES(LANES)
  ) u_prbs (
      .clk  (clk),
      .rst_n(rst_n),
      .step (prbs_slot),
      .load (!prbs_previous),
      .seed (csr.seed),
      .bits (prbs_bits)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: source select and Gray encode
  // ---------------------------------------------------------------------------
  logic     [BITS-1:0] pattern_bits;
  logic     [BITS-1:0] vector;
  symbols_t            signed_levels;

  assign pattern_bits = {(BITS / TX_PATTERN_W) {csr.pattern}};

  always_comb begin
    case (slot.source)
      TX_SOURCE_STREAM: vector = slot.fill ? pattern_bits : slot.data;
      TX_SOURCE_PRBS:   vector = prbs_bits;
      default:          vector = pattern_bits;
    endcase
  end

  // Odd positions leave negated, so the next stages form an alternating sum.
  // (MSB, LSB) gives the level {MSB, MSB ^ LSB}, and its negative mod 4 is
  // {LSB, MSB ^ LSB}.
  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      signed_levels[n][0] = vector[2*n+1] ^ vector[2*n];
      signed_levels[n][1] = n % 2 == 0 ? vector[2*n+1] : vector[2*n];
    end
  end

  logic     valid_1;
  logic     precode_1;
  symbols_t terms_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1   <= 1'b0;
      precode_1 <= 1'b0;
      terms_1   <= '0;
    end else begin
      valid_1   <= slot.valid && csr.run;
      precode_1 <= slot.precode;
      terms_1   <= signed_levels;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 and 3: alternating prefix sum
  // ---------------------------------------------------------------------------
  logic     valid_2;
  logic     precode_2;
  symbols_t partial_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2   <= 1'b0;
      precode_2 <= 1'b0;
      partial_2 <= '0;
    end else begin
      valid_2   <= valid_1 && csr.run;
      precode_2 <= precode_1;
      partial_2 <= prefix_levels(terms_1, 0, FIRST_LEVELS);
    end
  end

  logic     valid_3;
  logic     precode_3;
  symbols_t sums_3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_3   <= 1'b0;
      precode_3 <= 1'b0;
      sums_3    <= '0;
    end else begin
      valid_3   <= valid_2 && csr.run;
      precode_3 <= precode_2;
      sums_3    <= prefix_levels(partial_2, FIRST_LEVELS, LEVELS);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: carry and symbols sent
  // ---------------------------------------------------------------------------
  // With Q[n] the alternating sum up to n, the precoded symbol is
  // (-1)^n (Q[n] - carry). With precoding off the same form with Q[n-1] in
  // place of the carry returns s[n], so the unprecoded symbols need no
  // pipeline of their own.
  logic     [SYM_W-1:0] carry;
  symbols_t             sent;

  always_comb begin
    logic [SYM_W-1:0] base;
    logic [SYM_W-1:0] difference;
    for (int n = 0; n < LANES; n++) begin
      if (precode_3) begin
        base = carry;
      end else begin
        base = n == 0 ? '0 : sums_3[n-1];
      end
      difference = sums_3[n] - base;
      sent[n]    = n % 2 == 0 ? difference : -difference;
    end
  end

  // Precoding carry
  always_ff @(posedge clk) begin
    if (!rst_n || !csr.run) begin
      carry <= '0;
    end else if (valid_3) begin
      carry <= sent[LANES-1];
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sym.valid <= 1'b0;
      sym.sym   <= '0;
    end else begin
      sym.valid <= valid_3 && csr.run;
      sym.sym   <= sent;
    end
  end

endmodule
