// =============================================================================
// dm_decoder_checker.sv : decoder latency, mapping and PRBS checker assertions
// =============================================================================

module dm_decoder_checker
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             late_valid,
    input logic                             late_mlse,
    input logic [     LANES-1:0][SYM_W-1:0] late_sym,
    input logic [     LANES-1:0]            late_rel,
    input logic                             precode_en,
    input logic                             beat_valid,
    input logic                             beat_mlse,
    input logic [   2*LANES-1:0]            beat_data,
    input logic [     LANES-1:0]            beat_rel,
    input logic                             prbs_clear,
    input logic                             prbs_locked,
    input logic [   COUNT_W-1:0]            prbs_errors,
    input logic [   COUNT_W-1:0]            prbs_beats,
    input logic                             check_valid,
    input logic                             check_enable,
    input logic                             prbs_relock,
    input logic [PRBS_ORDER-1:0]            prbs_seed,
    input logic [PRBS_ORDER-1:0]            prbs_reference
);

  localparam int BITS = 2 * LANES;
  localparam logic [COUNT_W-1:0] MAX_STEP = BITS;

  function automatic logic [BITS-1:0] gray(input logic [LANES-1:0][SYM_W-1:0] sym);
    logic [BITS-1:0] bits;
    for (int p = 0; p < LANES; p++) begin
      bits[2*p+1] = sym[p][1];
      bits[2*p]   = sym[p][1] ^ sym[p][0];
    end
    return bits;
  endfunction

  // Two cycles out of reset, so that both decoder stages hold data
  logic [DECODER_LATENCY-1:0] running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= '0;
    end else begin
      running <= {running[DECODER_LATENCY-2:0], 1'b1};
    end
  end

  // ---------------------------------------------------------------------------
  // Latency and mapping
  // ---------------------------------------------------------------------------
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    running[DECODER_LATENCY-1] |->
      beat_valid == $past(
      late_valid, DECODER_LATENCY
  ) && beat_mlse == $past(
      late_mlse, DECODER_LATENCY
  ))
  else $error("beat valid or path flag off its latency");

  // With precoding off each beat is the Gray code of the late tap symbols.
  a_gray_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
    running[DECODER_LATENCY-1] && beat_valid && !$past(
      precode_en, DECODER_LATENCY
  ) |-> beat_data == gray(
      $past(late_sym, DECODER_LATENCY)
  ) && beat_rel == $past(
      late_rel, DECODER_LATENCY
  ))
  else $error("Gray decode does not match the late tap");

  // ---------------------------------------------------------------------------
  // PRBS counters
  // ---------------------------------------------------------------------------
  a_clear_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
    prbs_clear |=> prbs_errors == '0 && prbs_beats == '0)
  else $error("PRBS counters not cleared");

  a_beats_step :
  assert property (@(posedge clk) disable iff (!rst_n) !prbs_clear |=> prbs_beats == $past(
      prbs_beats
  ) || prbs_beats == $past(
      prbs_beats
  ) + 1'b1)
  else $error("PRBS_BEATS moved by more than one");

  a_errors_step :
  assert property (@(posedge clk) disable iff (!rst_n) !prbs_clear |=> prbs_errors >= $past(
      prbs_errors
  ) && prbs_errors - $past(
      prbs_errors
  ) <= MAX_STEP)
  else $error("PRBS_ERRORS moved backwards or by more than one vector");

  a_errors_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !prbs_clear ##1 prbs_errors != $past(
      prbs_errors
  ) |-> prbs_beats != $past(
      prbs_beats
  ) || prbs_beats == '1)
  else $error("PRBS_ERRORS moved without a checked vector");

  a_disable_unlocks :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid && !check_enable |=> !prbs_locked)
  else $error("PRBS checker stayed locked while disabled");

  // ---------------------------------------------------------------------------
  // PRBS lock seed
  // ---------------------------------------------------------------------------
  a_seed_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) prbs_relock |-> prbs_seed != '0)
  else $error("PRBS checker locked from an all-zero seed");

  a_reference_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) prbs_locked |-> prbs_reference != '0)
  else $error("PRBS checker locked with an all-zero reference");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  c_path_to_mlse :
  cover property (@(posedge clk) disable iff (!rst_n)
    late_valid && $past(late_valid) && late_mlse && !$past(late_mlse));

  c_path_to_slicer :
  cover property (@(posedge clk) disable iff (!rst_n)
    late_valid && $past(late_valid) && !late_mlse && $past(late_mlse));

  c_prbs_lock :
  cover property (@(posedge clk) disable iff (!rst_n) prbs_locked && !$past(prbs_locked));

  c_prbs_unlock :
  cover property (@(posedge clk) disable iff (!rst_n) !prbs_locked && $past(prbs_locked));

endmodule

bind dm_decoder dm_decoder_checker #(
    .LANES(LANES)
) u_decoder_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .late_valid    (late_tap.valid),
    .late_mlse     (late_tap.mlse),
    .late_sym      (late_tap.sym),
    .late_rel      (late_tap.rel),
    .precode_en    (cfg.precode_en),
    .beat_valid    (beat.valid),
    .beat_mlse     (beat.mlse),
    .beat_data     (beat.data),
    .beat_rel      (beat.rel),
    .prbs_clear    (csr.prbs_clear),
    .prbs_locked   (csr.prbs_locked),
    .prbs_errors   (csr.prbs_errors),
    .prbs_beats    (csr.prbs_beats),
    .check_valid   (u_prbs.valid_3),
    .check_enable  (u_prbs.enable_3),
    .prbs_relock   (u_prbs.relock),
    .prbs_seed     (u_prbs.data_1[2*LANES-1-:dm_pkg::PRBS_ORDER]),
    .prbs_reference(u_prbs.reference)
);
