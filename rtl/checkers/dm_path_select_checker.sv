// =============================================================================
// dm_path_select_checker.sv : path select keeps every vector whole
// =============================================================================

module dm_path_select_checker
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        path_mlse,
    input logic                        slicer_valid,
    input logic [LANES-1:0][  Y_W-1:0] slicer_y,
    input logic [LANES-1:0][SYM_W-1:0] slicer_sym,
    input logic [LANES-1:0]            slicer_rel,
    input logic                        mlse_valid,
    input logic [LANES-1:0][SYM_W-1:0] mlse_sym,
    input logic [LANES-1:0]            mlse_rel,
    input logic                        late_valid,
    input logic                        late_mlse,
    input logic [LANES-1:0][  Y_W-1:0] late_y,
    input logic [LANES-1:0][SYM_W-1:0] late_sym,
    input logic [LANES-1:0]            late_rel
);

  // A path request of cycle c applies to the vector on the select input in
  // cycle c + 60, one cycle before it leaves.
  localparam int REQUEST_DELAY = INGRESS_LATENCY + FFE_LATENCY + MLSE_LATENCY + 1;
  localparam int UP_W = $clog2(REQUEST_DELAY + 1);

  // ---------------------------------------------------------------------------
  // Request timing
  // ---------------------------------------------------------------------------
  logic [REQUEST_DELAY-1:0] request_q;
  logic [         UP_W-1:0] up_q;
  logic                     settled;
  logic                     take_mlse;
  logic                     taken;

  always_ff @(posedge clk) begin
    request_q <= {request_q[REQUEST_DELAY-2:0], path_mlse};
    if (!rst_n) begin
      up_q <= '0;
    end else if (int'(up_q) < REQUEST_DELAY) begin
      up_q <= up_q + 1'b1;
    end
  end

  assign settled   = rst_n && int'(up_q) == REQUEST_DELAY;
  assign take_mlse = request_q[REQUEST_DELAY-1] && mlse_valid;
  assign taken     = slicer_valid || take_mlse;

  // ---------------------------------------------------------------------------
  // Whole vectors
  // ---------------------------------------------------------------------------
  // Every output vector is the input vector of the cycle before, taken whole
  // from one path, so a path change cannot drop, repeat or shift a symbol.
  a_path_request_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled |=> late_valid == $past(taken) && late_mlse == $past(take_mlse))
  else $error("path select took the wrong path or vector");

  a_whole_vector :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled |=> late_y == ($past(taken) ? $past(slicer_y) : '0) &&
                late_sym == ($past(take_mlse) ? $past(mlse_sym) : $past(taken) ? $past(slicer_sym) : '0) &&
                late_rel == ($past(take_mlse) ? $past(mlse_rel) : $past(taken) ? $past(slicer_rel) : '0))
  else $error("path select output is not one whole input vector");

endmodule

bind dm_path_select dm_path_select_checker #(
    .LANES(LANES)
) u_path_select_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .path_mlse   (path_mlse),
    .slicer_valid(slicer_valid),
    .slicer_y    (slicer_y),
    .slicer_sym  (slicer_sym),
    .slicer_rel  (slicer_rel),
    .mlse_valid  (mlse_valid),
    .mlse_sym    (mlse_sym),
    .mlse_rel    (mlse_rel),
    .late_valid  (late_valid),
    .late_mlse   (late_mlse),
    .late_y      (late_y),
    .late_sym    (late_sym),
    .late_rel    (late_rel)
);
