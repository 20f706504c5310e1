// =============================================================================
// eq_decoder_top.sv : flat-port harness of the decoder for eqy
// =============================================================================

module eq_decoder_top
  import dm_pkg::*;
#(
    parameter int LANES = 16
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        late_valid,
    input  logic                        late_mlse,
    input  logic [LANES-1:0][  Y_W-1:0] late_y,
    input  logic [LANES-1:0][SYM_W-1:0] late_sym,
    input  logic [LANES-1:0]            late_rel,
    input  decoder_cfg_t                decoder_cfg,
    input  logic                        prbs_clear,
    output logic                        prbs_locked,
    output logic [         COUNT_W-1:0] prbs_errors,
    output logic [         COUNT_W-1:0] prbs_beats,
    output logic                        beat_valid,
    output logic                        beat_mlse,
    output logic [         2*LANES-1:0] beat_data,
    output logic [           LANES-1:0] beat_rel
);

  dm_decision_if #(.LANES(LANES)) late_tap ();
  dm_csr_if csr ();
  dm_beat_if #(.LANES(LANES)) beat ();

  assign late_tap.valid  = late_valid;
  assign late_tap.mlse   = late_mlse;
  assign late_tap.y      = late_y;
  assign late_tap.sym    = late_sym;
  assign late_tap.rel    = late_rel;
  assign csr.decoder_cfg = decoder_cfg;
  assign csr.prbs_clear  = prbs_clear;

  dm_decoder #(
      .LANES(LANES)
  ) u_decoder (
      .clk     (clk),
      .rst_n   (rst_n),
      .late_tap(late_tap),
      .csr     (csr),
      .beat    (beat)
  );

  assign prbs_locked = csr.prbs_locked;
  assign prbs_errors = csr.prbs_errors;
  assign prbs_beats  = csr.prbs_beats;
  assign beat_valid  = beat.valid;
  assign beat_mlse   = beat.mlse;
  assign beat_data   = beat.data;
  assign beat_rel    = beat.rel;

endmodule
