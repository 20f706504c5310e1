// =============================================================================
// dm_slicer_wrap.sv : flat-port wrapper of the slicer and delay line
// =============================================================================

module dm_slicer_wrap
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               ffe_in_valid,
    input  logic        [LANES-1:0][  Y_W-1:0] ffe_in_y,
    input  slicer_cfg_t                        csr_slicer_cfg,
    input  logic                               csr_path_mlse,
    input  logic        [SCALE_W-1:0]          target_scale,
    input  logic                               mlse_in_valid,
    input  logic                               mlse_in_mlse,
    input  logic        [LANES-1:0][  Y_W-1:0] mlse_in_y,
    input  logic        [LANES-1:0][SYM_W-1:0] mlse_in_sym,
    input  logic        [LANES-1:0]            mlse_in_rel,
    output logic                               early_tap_valid,
    output logic                               early_tap_mlse,
    output logic        [LANES-1:0][  Y_W-1:0] early_tap_y,
    output logic        [LANES-1:0][SYM_W-1:0] early_tap_sym,
    output logic        [LANES-1:0]            early_tap_rel,
    output logic                               late_tap_valid,
    output logic                               late_tap_mlse,
    output logic        [LANES-1:0][  Y_W-1:0] late_tap_y,
    output logic        [LANES-1:0][SYM_W-1:0] late_tap_sym,
    output logic        [LANES-1:0]            late_tap_rel
);

  dm_ffe_if #(.LANES(LANES)) ffe_in ();
  dm_csr_if csr ();
  dm_decision_if #(.LANES(LANES)) mlse_in ();
  dm_decision_if #(.LANES(LANES)) early_tap ();
  dm_decision_if #(.LANES(LANES)) late_tap ();
  dm_target_if target ();

  assign ffe_in.valid   = ffe_in_valid;
  assign ffe_in.y       = ffe_in_y;

  assign csr.slicer_cfg = csr_slicer_cfg;
  assign csr.path_mlse  = csr_path_mlse;

  assign target.scale   = target_scale;

  assign mlse_in.valid  = mlse_in_valid;
  assign mlse_in.mlse   = mlse_in_mlse;
  assign mlse_in.y      = mlse_in_y;
  assign mlse_in.sym    = mlse_in_sym;
  assign mlse_in.rel    = mlse_in_rel;

  dm_slicer #(
      .LANES(LANES)
  ) u_unit (
      .clk      (clk),
      .rst_n    (rst_n),
      .ffe_in   (ffe_in),
      .csr      (csr),
      .target   (target),
      .mlse_in  (mlse_in),
      .early_tap(early_tap),
      .late_tap (late_tap)
  );

  assign early_tap_valid = early_tap.valid;
  assign early_tap_mlse  = early_tap.mlse;
  assign early_tap_y     = early_tap.y;
  assign early_tap_sym   = early_tap.sym;
  assign early_tap_rel   = early_tap.rel;

  assign late_tap_valid  = late_tap.valid;
  assign late_tap_mlse   = late_tap.mlse;
  assign late_tap_y      = late_tap.y;
  assign late_tap_sym    = late_tap.sym;
  assign late_tap_rel    = late_tap.rel;

endmodule
