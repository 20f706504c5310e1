// =============================================================================
// dm_path_select_formal.sv : path changes keep every symbol in place
// =============================================================================

module dm_path_select_formal
  import dm_pkg::*;
#(
    parameter int LANES = 2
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
    input logic [LANES-1:0]            mlse_rel
);

  // A path request of cycle c applies to the vector on the select input in
  // cycle c + 60, which leaves one cycle later.
  localparam int REQUEST_DELAY = INGRESS_LATENCY + FFE_LATENCY + MLSE_LATENCY + 1;
  localparam int UP_W = $clog2(REQUEST_DELAY + 2);

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic                        late_valid;
  logic                        late_mlse;
  logic [LANES-1:0][  Y_W-1:0] late_y;
  logic [LANES-1:0][SYM_W-1:0] late_sym;
  logic [LANES-1:0]            late_rel;

  dm_path_select #(
      .LANES(LANES)
  ) u_unit (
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

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Cycles with rst_n high, counted up to the request delay
  logic [UP_W-1:0] up_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_q <= '0;
    end else if (int'(up_q) <= REQUEST_DELAY) begin
      up_q <= up_q + 1'b1;
    end
  end

  logic [REQUEST_DELAY-1:0] request_q;

  always_ff @(posedge clk) begin
    request_q <= {request_q[REQUEST_DELAY-2:0], path_mlse};
  end

  // Input vectors one cycle back
  logic                        take_mlse_q;
  logic                        slicer_valid_q;
  logic [LANES-1:0][  Y_W-1:0] slicer_y_q;
  logic [LANES-1:0][SYM_W-1:0] slicer_sym_q;
  logic [LANES-1:0]            slicer_rel_q;
  logic [LANES-1:0][SYM_W-1:0] mlse_sym_q;
  logic [LANES-1:0]            mlse_rel_q;

  always_ff @(posedge clk) begin
    take_mlse_q    <= request_q[REQUEST_DELAY-1] && mlse_valid;
    slicer_valid_q <= slicer_valid;
    slicer_y_q     <= slicer_y;
    slicer_sym_q   <= slicer_sym;
    slicer_rel_q   <= slicer_rel;
    mlse_sym_q     <= mlse_sym;
    mlse_rel_q     <= mlse_rel;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Every output vector is the input vector of the cycle before, taken whole
  // from the path its request named, so a path change can neither drop,
  // repeat nor shift a symbol.
  always_comb begin
    if (started_q && int'(up_q) > REQUEST_DELAY) begin
      assert (late_valid == (slicer_valid_q || take_mlse_q));
      assert (late_mlse == take_mlse_q);
      assert (late_y == (late_valid ? slicer_y_q : '0));

      if (take_mlse_q) begin
        assert (late_sym == mlse_sym_q);
        assert (late_rel == mlse_rel_q);
      end else if (slicer_valid_q) begin
        assert (late_sym == slicer_sym_q);
        assert (late_rel == slicer_rel_q);
      end else begin
        assert (late_sym == '0);
        assert (late_rel == '0);
      end
    end
  end

endmodule
