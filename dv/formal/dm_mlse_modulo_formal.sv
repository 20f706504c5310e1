// =============================================================================
// dm_mlse_modulo_formal.sv : modulo ACS compare against exact metrics
// =============================================================================

module dm_mlse_modulo_formal
  import dm_pkg::*;
#(
    parameter  int STATES   = MLSE_WIDE_STATES,
    localparam int PM_W     = mlse_pm_width(STATES),
    localparam int ENTRIES  = mlse_entries(STATES),
    localparam int OFFSET_W = $clog2(2 * MLSE_BM_MAX + 1)
) (
    input logic [       STATES-1:0][ OFFSET_W-1:0] offset,
    input logic [         PM_W-1:0]                base,
    input logic [       STATES-1:0]                last_in,
    input logic [      ENTRIES-1:0][MLSE_BM_W-1:0] bm,
    input logic [MLSE_MARGIN_W-1:0]                margin
);

  localparam int WAYS = 4;

  // Largest spread of the metrics entering a step. A four-state step reaches
  // every state, an eight-state step only one subset, so the eight-state
  // metrics spread over two branch metrics.
  localparam int SPREAD = STATES == MLSE_WIDE_STATES ? 2 * MLSE_BM_MAX : MLSE_BM_MAX;
  localparam int EXACT_W = OFFSET_W + 2;

  if (SPREAD + MLSE_BM_MAX >= 2 ** (PM_W - 1)) begin : g_bound_check
    $error("candidate spread does not fit the signed metric range");
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic [STATES-1:0][ PM_W-1:0] pm_in;
  logic [STATES-1:0][ PM_W-1:0] pm_out;
  logic [STATES-1:0][SYM_W-1:0] decision;
  logic [STATES-1:0]            low_margin;

  // The exact metric of state s is base + offset[s], so the metrics on the
  // unit are their exact values modulo 2**PM_W.
  for (genvar s = 0; s < STATES; s++) begin : g_metric
    assign pm_in[s] = base + PM_W'(offset[s]);
  end

  dm_mlse_acs #(
      .STATES(STATES)
  ) u_unit (
      .pm_in     (pm_in),
      .last_in   (last_in),
      .bm        (bm),
      .margin    (margin),
      .pm_out    (pm_out),
      .decision  (decision),
      .low_margin(low_margin)
  );

  // ---------------------------------------------------------------------------
  // Spread bound
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      assume (int'(offset[s]) <= SPREAD);
    end
  end

  // ---------------------------------------------------------------------------
  // Exact reference
  // ---------------------------------------------------------------------------
  for (genvar ns = 0; ns < STATES; ns++) begin : g_state
    logic [WAYS-1:0][EXACT_W-1:0] exact;
    logic [WAYS-1:0][   WAYS-1:0] at_most;
    logic [WAYS-1:0][   WAYS-1:0] close;
    logic [     1:0]              winner;
    logic [     1:0]              left;
    logic [     1:0]              right;
    logic                         near;

    // Candidate k of the datasheet trellis
    always_comb begin
      for (int k = 0; k < WAYS; k++) begin
        int source;
        int entry;
        if (STATES == MLSE_WIDE_STATES) begin
          int symbol;
          int subset;
          int member;
          int oldest;
          symbol = ns / 2;
          subset = ns % 2;
          member = k / 2;
          oldest = k % 2;
          source = 4 * member + 2 * subset + oldest;
          entry  = 16 * symbol + 4 * (2 * member + subset) + 2 * int'(last_in[source]) + oldest;
        end else begin
          source = k;
          entry  = 4 * ns + k;
        end
        exact[k] = EXACT_W'(offset[source]) + EXACT_W'(bm[entry]);
      end
    end

    // Exact compares of every pair and margin tests of every ordered pair
    always_comb begin
      for (int x = 0; x < WAYS; x++) begin
        for (int y = 0; y < WAYS; y++) begin
          at_most[x][y] = exact[x] <= exact[y];
          close[x][y]   = x != y && exact[x] < exact[y] + EXACT_W'(margin);
        end
      end
    end

    // Tree (0, 1), (2, 3), then the two winners, left kept on a tie. The
    // final compare is written out for each pair of first-round winners.
    always_comb begin
      left  = at_most[0][1] ? 2'd0 : 2'd1;
      right = at_most[2][3] ? 2'd2 : 2'd3;
      case ({
        left[0], right[0]
      })
        2'b00:   winner = at_most[0][2] ? left : right;
        2'b01:   winner = at_most[0][3] ? left : right;
        2'b10:   winner = at_most[1][2] ? left : right;
        default: winner = at_most[1][3] ? left : right;
      endcase
    end

    always_comb begin
      near = 1'b0;
      for (int x = 0; x < WAYS; x++) begin
        if (x != int'(winner)) begin
          near |= close[x][winner];
        end
      end
    end

    // -------------------------------------------------------------------------
    // Properties
    // -------------------------------------------------------------------------
    always_comb begin
      assert (decision[ns] == winner);
      assert (pm_out[ns] == base + PM_W'(exact[winner]));
      assert (low_margin[ns] == near);
    end
  end

endmodule
