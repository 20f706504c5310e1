// =============================================================================
// dm_slicer.sv : slicer, matched delay line and path select
// =============================================================================

module dm_slicer
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input logic              clk,
    input logic              rst_n,
          dm_ffe_if.snk      ffe_in,
          dm_csr_if.slicer   csr,
          dm_target_if.unit  target,
          dm_decision_if.snk mlse_in,
          dm_decision_if.src early_tap,
          dm_decision_if.src late_tap
);

  // ---------------------------------------------------------------------------
  // Slicer
  // ---------------------------------------------------------------------------
  dm_slicer_core #(
      .LANES(LANES)
  ) u_core (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (csr.slicer_cfg),
      .target_scale(target.scale),
      .in_valid    (ffe_in.valid),
      .in_y        (ffe_in.y),
      .out_valid   (early_tap.valid),
      .out_y       (early_tap.y),
      .out_sym     (early_tap.sym),
      .out_rel     (early_tap.rel)
  );

  assign early_tap.mlse = 1'b0;

  // ---------------------------------------------------------------------------
  // Delay line
  // ---------------------------------------------------------------------------
  logic                        delayed_valid;
  logic [LANES-1:0][  Y_W-1:0] delayed_y;
  logic [LANES-1:0][SYM_W-1:0] delayed_sym;
  logic [LANES-1:0]            delayed_rel;

  dm_slicer_delay #(
      .LANES(LANES)
  ) u_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (early_tap.valid),
      .in_y     (early_tap.y),
      .in_sym   (early_tap.sym),
      .in_rel   (early_tap.rel),
      .out_valid(delayed_valid),
      .out_y    (delayed_y),
      .out_sym  (delayed_sym),
      .out_rel  (delayed_rel)
  );

  // ---------------------------------------------------------------------------
  // Path select
  // ---------------------------------------------------------------------------
  dm_path_select #(
      .LANES(LANES)
  ) u_select (
      .clk         (clk),
      .rst_n       (rst_n),
      .path_mlse   (csr.path_mlse),
      .slicer_valid(delayed_valid),
      .slicer_y    (delayed_y),
      .slicer_sym  (delayed_sym),
      .slicer_rel  (delayed_rel),
      .mlse_valid  (mlse_in.valid),
      .mlse_sym    (mlse_in.sym),
      .mlse_rel    (mlse_in.rel),
      .late_valid  (late_tap.valid),
      .late_mlse   (late_tap.mlse),
      .late_y      (late_tap.y),
      .late_sym    (late_tap.sym),
      .late_rel    (late_tap.rel)
  );

endmodule
