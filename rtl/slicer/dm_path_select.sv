// =============================================================================
// dm_path_select.sv : per-vector choice of slicer or MLSE decisions
// =============================================================================

module dm_path_select
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        path_mlse,
    input  logic                        slicer_valid,
    input  logic [LANES-1:0][  Y_W-1:0] slicer_y,
    input  logic [LANES-1:0][SYM_W-1:0] slicer_sym,
    input  logic [LANES-1:0]            slicer_rel,
    input  logic                        mlse_valid,
    input  logic [LANES-1:0][SYM_W-1:0] mlse_sym,
    input  logic [LANES-1:0]            mlse_rel,
    output logic                        late_valid,
    output logic                        late_mlse,
    output logic [LANES-1:0][  Y_W-1:0] late_y,
    output logic [LANES-1:0][SYM_W-1:0] late_sym,
    output logic [LANES-1:0]            late_rel
);

  // ---------------------------------------------------------------------------
  // Path setting pipeline
  // ---------------------------------------------------------------------------
  // The select stage handles a vector MLSE_LATENCY cycles after the FFE
  // output. Every stage loads the current setting during rst_n.
  localparam int PATH_DELAY = INGRESS_LATENCY + FFE_LATENCY + MLSE_LATENCY + 1;

  logic [PATH_DELAY-1:0] path_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      path_pipe <= {PATH_DELAY{path_mlse}};
    end else begin
      path_pipe <= {path_pipe[PATH_DELAY-2:0], path_mlse};
    end
  end

  logic use_mlse;
  assign use_mlse = path_pipe[PATH_DELAY-1];

  // ---------------------------------------------------------------------------
  // Select
  // ---------------------------------------------------------------------------
  // y comes from the delay line on both paths, and a vector the MLSE did not
  // decide takes the slicer's decisions. Invalid vectors carry zero payload,
  // because the delay line RAM still holds words from before rst_n.
  logic take_slicer;
  logic take_mlse;

  assign take_mlse   = use_mlse && mlse_valid;
  assign take_slicer = slicer_valid && !take_mlse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_valid <= 1'b0;
      late_mlse  <= 1'b0;
      late_y     <= '0;
      late_sym   <= '0;
      late_rel   <= '0;
    end else begin
      late_valid <= take_slicer || take_mlse;
      late_mlse  <= take_mlse;
      late_y     <= (take_slicer || take_mlse) ? slicer_y : '0;
      late_sym   <= take_slicer ? slicer_sym : take_mlse ? mlse_sym : '0;
      late_rel   <= take_slicer ? slicer_rel : take_mlse ? mlse_rel : '0;
    end
  end

endmodule
