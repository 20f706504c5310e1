// =============================================================================
// eq_level_est8_top.sv : flat-port eight-state level estimator harness for eqy
// =============================================================================

module eq_level_est8_top
  import dm_pkg::*;
#(
    parameter  int LANES   = 4,
    localparam int ENTRIES = MLSE_WIDE_ENTRIES
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           presetn,
    input  logic                                           follow,
    input  logic                                           acquire,
    input  logic                                           late_valid,
    input  logic                                           late_mlse,
    input  logic [             LANES-1:0][        Y_W-1:0] late_y,
    input  logic [             LANES-1:0][      SYM_W-1:0] late_sym,
    input  logic [             LANES-1:0]                  late_rel,
    input  logic                                           wr,
    input  logic [LEVEL_WIDE_INDEX_W-1:0]                  wr_index,
    input  logic [       LEVEL_ACC_W-1:0]                  wr_data,
    input  logic [                   1:0]                  wr_bytes,
    input  logic                                           init,
    input  logic                                           freeze,
    input  logic [      LEVEL_STEP_W-1:0]                  step,
    input  logic [           SCALE_W-1:0]                  init_scale,
    input  logic [           ALPHA_W-1:0]                  init_alpha,
    input  logic [            BETA_W-1:0]                  init_beta,
    input  logic                                           seq_init,
    input  logic [           SCALE_W-1:0]                  seq_scale,
    input  logic [           ALPHA_W-1:0]                  seq_alpha,
    input  logic [            BETA_W-1:0]                  seq_beta,
    output logic [           ENTRIES-1:0][LEVEL_ACC_W-1:0] entry,
    output logic [           ENTRIES-1:0][        Y_W-1:0] table_y
);

  dm_decision_if #(.LANES(LANES)) late_tap ();
  dm_level_host_if #(.ENTRIES(ENTRIES)) host ();
  dm_level_if #(.ENTRIES(ENTRIES)) level ();

  assign late_tap.valid  = late_valid;
  assign late_tap.mlse   = late_mlse;
  assign late_tap.y      = late_y;
  assign late_tap.sym    = late_sym;
  assign late_tap.rel    = late_rel;

  assign host.wr         = wr;
  assign host.wr_index   = wr_index;
  assign host.wr_data    = wr_data;
  assign host.wr_bytes   = wr_bytes;
  assign host.init       = init;
  assign host.freeze     = freeze;
  assign host.step       = step;
  assign host.init_scale = init_scale;
  assign host.init_alpha = init_alpha;
  assign host.init_beta  = init_beta;
  assign host.seq_init   = seq_init;
  assign host.seq_scale  = seq_scale;
  assign host.seq_alpha  = seq_alpha;
  assign host.seq_beta   = seq_beta;

  dm_level_est #(
      .LANES (LANES),
      .STATES(MLSE_WIDE_STATES)
  ) u_level_est (
      .clk     (clk),
      .rst_n   (rst_n),
      .presetn (presetn),
      .follow  (follow),
      .acquire (acquire),
      .late_tap(late_tap),
      .host    (host),
      .level   (level)
  );

  assign entry   = host.entry;
  assign table_y = level.table_y;

endmodule
