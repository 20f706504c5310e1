// =============================================================================
// dm_tx_ffe_set_formal.sv : one FFE set per transmit vector
// =============================================================================

module dm_tx_ffe_set_formal
  import dm_tx_pkg::*;
#(
    parameter int LANES    = 32,
    parameter int POSITION = LANES - 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        run,
    input logic                        sym_valid,
    input logic [LANES-1:0][SYM_W-1:0] sym,
    input tx_ffe_set_t                 ffe_set,
    input logic [  TX_CURSOR_W-1:0]    tap
);

  localparam int SYM_AT   = 5;
  localparam int SET_AT   = TX_FFE_COMMIT_LAG;
  localparam int Y_AT     = 10;
  localparam int STREAK_W = 4;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  dm_tx_csr_if csr ();
  dm_tx_sym_if #(.LANES(LANES)) symbols ();
  dm_tx_y_if #(.LANES(LANES)) filtered ();

  dm_tx_ffe #(
      .LANES(LANES)
  ) u_unit (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr),
      .sym(symbols),
      .y(filtered)
  );

  // The set is a free input in every cycle with one nonzero tap at a fixed
  // free index, so a tap or cursor a position takes in another cycle than the
  // slot's own shows up as a wrong y, without a full sum to compare.
  assign csr.run       = run;
  assign csr.ffe_set   = ffe_set;
  assign symbols.valid = sym_valid;
  assign symbols.sym   = sym;

  // ---------------------------------------------------------------------------
  // Inputs as the encoder gives them
  // ---------------------------------------------------------------------------
  logic                   up_q = 1'b0;
  logic [   STREAK_W-1:0] streak_q;
  logic [TX_CURSOR_W-1:0] tap_q;

  always_ff @(posedge clk) begin
    up_q  <= 1'b1;
    tap_q <= tap;
    if (!run) begin
      streak_q <= '0;
    end else if (streak_q != '1) begin
      streak_q <= streak_q + 1'b1;
    end
  end

  always_comb begin
    if (!up_q) begin
      assume (!rst_n);
    end else begin
      assume (tap == tap_q);
    end
    for (int k = 0; k < TX_TAPS; k++) begin
      if (k != int'(tap)) begin
        assume (ffe_set.coef[k] == '0);
      end
    end
    if (!rst_n) begin
      assume (!run);
    end
    if (sym_valid) begin
      assume (int'(streak_q) >= SYM_AT);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference filter
  // ---------------------------------------------------------------------------
  function automatic int level(input logic [SYM_W-1:0] symbol);
    case (symbol)
      2'd0:    return -3;
      2'd1:    return -1;
      2'd2:    return 1;
      default: return 3;
    endcase
  endfunction

  logic [LANES-1:0][SYM_W-1:0] older_q;
  logic [LANES-1:0][SYM_W-1:0] middle_q;
  logic                        older_valid_q;
  logic                        middle_valid_q;

  always_ff @(posedge clk) begin
    older_q        <= middle_q;
    older_valid_q  <= middle_valid_q;
    middle_q       <= sym;
    middle_valid_q <= sym_valid;
  end

  // Level of one entry of the three slots, 0 where the slot carried no vector
  function automatic int entry_level(input int entry,
                                     input logic [LANES-1:0][SYM_W-1:0] older,
                                     input logic older_valid,
                                     input logic [LANES-1:0][SYM_W-1:0] middle,
                                     input logic middle_valid,
                                     input logic [LANES-1:0][SYM_W-1:0] newer,
                                     input logic newer_valid);
    if (entry < LANES) begin
      return older_valid ? level(older[entry]) : 0;
    end else if (entry < 2 * LANES) begin
      return middle_valid ? level(middle[entry-LANES]) : 0;
    end else begin
      return newer_valid ? level(newer[entry-2*LANES]) : 0;
    end
  endfunction

  function automatic logic [TX_Y_W-1:0] filter(input int position, input tx_ffe_set_t set,
                                               input logic [TX_CURSOR_W-1:0] single,
                                               input logic [LANES-1:0][SYM_W-1:0] newer,
                                               input logic newer_valid);
    int sum;
    int rounded;
    sum = int'(signed'(set.coef[single])) *
          entry_level(LANES + position + int'(set.cursor) - int'(single),
                      older_q, older_valid_q, middle_q, middle_valid_q, newer, newer_valid);
    rounded = (sum + 1) >>> 1;
    rounded = (rounded > 511) ? 511 : (rounded < -512) ? -512 : rounded;
    return TX_Y_W'(rounded);
  endfunction

  // One position per proof, against the set of the cycle its slot uses,
  // carried to the cycle y leaves. A proof of every position at once gave no
  // answer within minutes, so the position is a parameter set in the .sby file.
  localparam int CARRY = Y_AT - SET_AT;

  logic [CARRY-1:0][TX_Y_W-1:0] expected_q;

  always_ff @(posedge clk) begin
    expected_q <= {expected_q[CARRY-2:0], filter(POSITION, ffe_set, tap, sym, sym_valid)};
  end

  always_comb begin
    if (up_q && filtered.valid) begin
      assert (filtered.y[POSITION] == expected_q[CARRY-1]);
    end
  end

endmodule
