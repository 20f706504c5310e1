// =============================================================================
// dm_mlse_wrap.sv : flat-port wrapper of the MLSE for synthesis
// =============================================================================

module dm_mlse_wrap
  import dm_pkg::*;
#(
    parameter  int LANES   = MLSE_BLOCK,
    parameter  int STATES  = MLSE_STATES,
    localparam int MERGE_W = $clog2(LANES / MLSE_BLOCK + 1),
    localparam int ENTRIES = mlse_entries(STATES)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               ffe_valid,
    input  logic      [  LANES-1:0][  Y_W-1:0] ffe_y,
    input  logic      [ENTRIES-1:0][  Y_W-1:0] table_y,
    input  mlse_cfg_t                          mlse_cfg,
    input  logic                               mlse_en,
    input  logic                               mlse_clear,
    output logic      [COUNT_W-1:0]            mlse_merges,
    output logic      [COUNT_W-1:0]            mlse_vectors,
    output logic                               out_valid,
    output logic                               out_mlse,
    output logic      [  LANES-1:0][  Y_W-1:0] out_y,
    output logic      [  LANES-1:0][SYM_W-1:0] out_sym,
    output logic      [  LANES-1:0]            out_rel,
    output logic      [MERGE_W-1:0]            out_merges
);

  dm_ffe_if #(.LANES(LANES)) ffe_in ();
  dm_level_if #(.ENTRIES(ENTRIES)) level ();
  dm_csr_if csr ();
  dm_decision_if #(.LANES(LANES)) mlse_out ();

  assign ffe_in.valid   = ffe_valid;
  assign ffe_in.y       = ffe_y;
  assign level.table_y  = table_y;
  assign csr.mlse_cfg   = mlse_cfg;
  assign csr.mlse_en    = mlse_en;
  assign csr.mlse_clear = mlse_clear;

  dm_mlse #(
      .LANES (LANES),
      .STATES(STATES)
  ) u_mlse (
      .clk     (clk),
      .rst_n   (rst_n),
      .ffe_in  (ffe_in),
      .level   (level),
      .csr     (csr),
      .mlse_out(mlse_out),
      .merges  (out_merges)
  );

  assign mlse_merges  = csr.mlse_merges;
  assign mlse_vectors = csr.mlse_vectors;
  assign out_valid    = mlse_out.valid;
  assign out_mlse     = mlse_out.mlse;
  assign out_y        = mlse_out.y;
  assign out_sym      = mlse_out.sym;
  assign out_rel      = mlse_out.rel;

endmodule
