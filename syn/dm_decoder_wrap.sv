// =============================================================================
// dm_decoder_wrap.sv : flat-port wrapper of the decoder
// =============================================================================

module dm_decoder_wrap
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  late_tap_valid,
    input  logic                                  late_tap_mlse,
    input  logic         [  LANES-1:0][  Y_W-1:0] late_tap_y,
    input  logic         [  LANES-1:0][SYM_W-1:0] late_tap_sym,
    input  logic         [  LANES-1:0]            late_tap_rel,
    input  decoder_cfg_t                          csr_decoder_cfg,
    input  logic                                  csr_prbs_clear,
    output logic                                  csr_prbs_locked,
    output logic         [COUNT_W-1:0]            csr_prbs_errors,
    output logic         [COUNT_W-1:0]            csr_prbs_beats,
    output logic                                  beat_valid,
    output logic                                  beat_mlse,
    output logic         [2*LANES-1:0]            beat_data,
    output logic         [  LANES-1:0]            beat_rel
);

  dm_decision_if #(.LANES(LANES)) late_tap ();
  dm_csr_if csr ();
  dm_beat_if #(.LANES(LANES)) beat ();

  assign late_tap.valid  = late_tap_valid;
  assign late_tap.mlse   = late_tap_mlse;
  assign late_tap.y      = late_tap_y;
  assign late_tap.sym    = late_tap_sym;
  assign late_tap.rel    = late_tap_rel;

  assign csr.decoder_cfg = csr_decoder_cfg;
  assign csr.prbs_clear  = csr_prbs_clear;

  dm_decoder #(
      .LANES(LANES)
  ) u_unit (
      .clk     (clk),
      .rst_n   (rst_n),
      .late_tap(late_tap),
      .csr     (csr),
      .beat    (beat)
  );

  assign csr_prbs_locked = csr.prbs_locked;
  assign csr_prbs_errors = csr.prbs_errors;
  assign csr_prbs_beats  = csr.prbs_beats;

  assign beat_valid      = beat.valid;
  assign beat_mlse       = beat.mlse;
  assign beat_data       = beat.data;
  assign beat_rel        = beat.rel;

endmodule
