// =============================================================================
// dm_mlse_acs.sv : four-way add-compare-select step
// =============================================================================

module dm_mlse_acs
  import dm_pkg::*;
#(
    parameter  int STATES       = MLSE_STATES,
    parameter  int LOW_MARGIN_W = MLSE_BM_W,
    localparam int PM_W         = mlse_pm_width(STATES),
    localparam int ENTRIES      = mlse_entries(STATES)
) (
    input  logic [      STATES-1:0][     PM_W-1:0] pm_in,
    input  logic [      STATES-1:0]                last_in,
    input  logic [     ENTRIES-1:0][MLSE_BM_W-1:0] bm,
    input  logic [LOW_MARGIN_W-1:0]                margin,
    output logic [      STATES-1:0][     PM_W-1:0] pm_out,
    output logic [      STATES-1:0][    SYM_W-1:0] decision,
    output logic [      STATES-1:0]                low_margin
);

  localparam int WAYS = 4;
  localparam int PAIRS = 6;
  localparam int TOP = PM_W - 1;

  // Candidate pairs, first operand always the lower candidate
  localparam int PAIR_LEFT[PAIRS] = '{0, 2, 0, 0, 1, 1};
  localparam int PAIR_RIGHT[PAIRS] = '{1, 3, 2, 3, 2, 3};
  localparam int P01 = 0;
  localparam int P23 = 1;
  localparam int P02 = 2;
  localparam int P03 = 3;
  localparam int P12 = 4;
  localparam int P13 = 5;

  // Carry row of a 3:2 compressor, below the top bit
  function automatic logic [TOP-1:0] majority(input logic [TOP-1:0] a, input logic [TOP-1:0] b,
                                              input logic [TOP-1:0] c);
    return (a & b) | (a & c) | (b & c);
  endfunction

  if (STATES != MLSE_STATES && STATES != MLSE_WIDE_STATES) begin : g_states_check
    $error("dm_mlse_acs is written for four or eight trellis states");
  end
  if (LOW_MARGIN_W >= PM_W) begin : g_margin_check
    $error("margin must be narrower than the path metric");
  end

  // ---------------------------------------------------------------------------
  // Negated margin terms
  // ---------------------------------------------------------------------------
  // The margin is static, so both negations sit off the metric path.
  logic [PM_W-1:0] margin_neg;
  logic [PM_W-1:0] margin_neg_plus2;

  assign margin_neg       = PM_W'(0) - PM_W'(margin);
  assign margin_neg_plus2 = PM_W'(2) - PM_W'(margin);

  if (STATES == MLSE_STATES) begin : g_no_survivor
    logic unused_last;
    assign unused_last = ^last_in;
  end

  for (genvar ns = 0; ns < STATES; ns++) begin : g_state

    logic [ WAYS-1:0][     PM_W-1:0] source_pm;
    logic [ WAYS-1:0][MLSE_BM_W-1:0] source_bm;
    logic [ WAYS-1:0][     PM_W-1:0] candidate;
    logic [PAIRS-1:0]                le;
    logic [ WAYS-1:0][     WAYS-1:0] near;
    logic [ WAYS-1:0]                win;
    logic [ WAYS-1:0]                win_near;

    // -------------------------------------------------------------------------
    // Sources of the four candidates
    // -------------------------------------------------------------------------
    for (genvar k = 0; k < WAYS; k++) begin : g_source
      if (STATES == MLSE_STATES) begin : g_full
        assign source_pm[k] = pm_in[k];
        assign source_bm[k] = bm[WAYS*ns+k];
      end else begin : g_reduced
        // State 2a + u takes 4m + 2u + t as candidate 2m + t. The survivor
        // bit of the source picks the member of the oldest symbol's subset.
        localparam int SYMBOL = ns / 2;
        localparam int SUBSET = ns % 2;
        localparam int MEMBER = k / 2;
        localparam int OLDEST = k % 2;
        localparam int SOURCE = 4 * MEMBER + 2 * SUBSET + OLDEST;
        localparam int PREVIOUS = 2 * MEMBER + SUBSET;
        localparam int ENTRY = 16 * SYMBOL + 4 * PREVIOUS + OLDEST;

        assign source_pm[k] = pm_in[SOURCE];
        assign source_bm[k] = last_in[SOURCE] ? bm[ENTRY+2] : bm[ENTRY];
      end
    end

    // -------------------------------------------------------------------------
    // Candidate metrics
    // -------------------------------------------------------------------------
    for (genvar k = 0; k < WAYS; k++) begin : g_candidate
      assign candidate[k] = source_pm[k] + PM_W'(source_bm[k]);
      assign near[k][k]   = 1'b0;
    end

    // -------------------------------------------------------------------------
    // Pairwise compare in carry-save form
    // -------------------------------------------------------------------------
    for (genvar p = 0; p < PAIRS; p++) begin : g_pair
      localparam int L = PAIR_LEFT[p];
      localparam int R = PAIR_RIGHT[p];

      logic [PM_W-1:0] op_pm_left;
      logic [PM_W-1:0] op_pm_right;
      logic [PM_W-1:0] op_bm_left;
      logic [PM_W-1:0] op_bm_right;
      logic [PM_W-1:0] row1_sum;
      logic [PM_W-1:0] row1_carry;
      logic [ TOP-1:0] row1_major;
      logic [PM_W-1:0] diff_sum;
      logic [PM_W-1:0] diff_carry;
      logic [ TOP-1:0] diff_major;
      logic [PM_W-1:0] diff;
      logic [PM_W-1:0] zero_bit;
      logic            diff_zero;
      logic [PM_W-1:0] fwd_sum;
      logic [PM_W-1:0] fwd_carry;
      logic [ TOP-1:0] fwd_major;
      logic [PM_W-1:0] fwd;
      logic [PM_W-1:0] rev_sum;
      logic [PM_W-1:0] rev_carry;
      logic [ TOP-1:0] rev_major;
      logic [PM_W-1:0] rev;

      // left minus right: pm_l + ~pm_r + bm_l + ~bm_r + 2, the two ones
      // entering through the free carry slots
      assign op_pm_left = source_pm[L];
      assign op_pm_right = ~source_pm[R];
      assign op_bm_left = PM_W'(source_bm[L]);
      assign op_bm_right = ~PM_W'(source_bm[R]);

      assign row1_sum = op_pm_left ^ op_pm_right ^ op_bm_left;
      assign row1_major = majority(op_pm_left[TOP-1:0], op_pm_right[TOP-1:0], op_bm_left[TOP-1:0]);
      assign row1_carry = {row1_major, 1'b1};

      assign diff_sum = row1_sum ^ row1_carry ^ op_bm_right;
      assign diff_major = majority(row1_sum[TOP-1:0], row1_carry[TOP-1:0], op_bm_right[TOP-1:0]);
      assign diff_carry = {diff_major, 1'b1};

      // Sign of the difference
      assign diff = diff_sum + diff_carry;

      // Zero test straight from the carry-save pair, in parallel with the sign
      assign zero_bit[0] = ~(diff_sum[0] ^ diff_carry[0]);
      for (genvar b = 1; b < PM_W; b++) begin : g_zero
        assign zero_bit[b] = (diff_sum[b] ^ diff_carry[b]) == (diff_sum[b-1] | diff_carry[b-1]);
      end
      assign diff_zero = &zero_bit;

      assign le[p] = diff[TOP] | diff_zero;

      // Margin tests, valid while the candidate spread stays below 2**(PM_W-1)
      // right wins: left - right - margin
      assign fwd_sum = diff_sum ^ diff_carry ^ margin_neg;
      assign fwd_major = majority(diff_sum[TOP-1:0], diff_carry[TOP-1:0], margin_neg[TOP-1:0]);
      assign fwd_carry = {fwd_major, 1'b0};
      assign fwd = fwd_sum + fwd_carry;
      assign near[R][L] = fwd[TOP];

      // left wins: right - left - margin = ~sum + ~carry + (2 - margin)
      assign rev_sum = ~diff_sum ^ ~diff_carry ^ margin_neg_plus2;
      assign rev_major = majority(
          ~diff_sum[TOP-1:0], ~diff_carry[TOP-1:0], margin_neg_plus2[TOP-1:0]
      );
      assign rev_carry = {rev_major, 1'b0};
      assign rev = rev_sum + rev_carry;
      assign near[L][R] = rev[TOP];
    end

    // -------------------------------------------------------------------------
    // Select
    // -------------------------------------------------------------------------
    // Equivalent to the tree (0,1), (2,3), then the two winners, with the left
    // operand kept on ties.
    assign win[0] = le[P01] & (le[P23] ? le[P02] : le[P03]);
    assign win[1] = ~le[P01] & (le[P23] ? le[P12] : le[P13]);
    assign win[2] = le[P23] & ~(le[P01] ? le[P02] : le[P12]);
    assign win[3] = ~le[P23] & ~(le[P01] ? le[P03] : le[P13]);

    always_comb begin
      pm_out[ns] = '0;
      for (int k = 0; k < WAYS; k++) begin
        pm_out[ns] |= candidate[k] & {PM_W{win[k]}};
        win_near[k] = win[k] & (|near[k]);
      end
    end

    assign decision[ns]   = {win[3] | win[2], win[3] | win[1]};
    assign low_margin[ns] = |win_near;
  end

endmodule
