// =============================================================================
// dm_stream_order_formal.sv : output stream order, drops and gap marking
// =============================================================================

module dm_stream_order_formal
  import dm_pkg::*;
#(
    parameter int LANES = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             beat_valid,
    input logic             beat_mlse,
    input logic [LANES-1:0] beat_rel,
    input logic             lane_en,
    input logic             out_en,
    input logic             locked,
    input logic             drop_clear,
    input logic             m_axis_tready
);

  localparam int DATA_W = 2 * LANES;
  localparam int USER_W = LANES + TUSER_STATUS_W;
  localparam int SEQ_W = 3;
  localparam int SEQ_SIZE = 1 << SEQ_W;
  localparam int GAP_BIT = LANES + TUSER_GAP;
  localparam int STALL_W = 3;

  if (DATA_W < SEQ_W) begin : g_width_check
    $error("the beat data must hold a sequence number");
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  dm_beat_if #(.LANES(LANES)) beat ();
  dm_csr_if csr ();

  logic              m_axis_tvalid;
  logic [DATA_W-1:0] m_axis_tdata;
  logic [USER_W-1:0] m_axis_tuser;

  dm_stream_out #(
      .LANES(LANES)
  ) u_unit (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat         (beat),
      .csr          (csr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser)
  );

  // Every written beat carries its own sequence number as data. Data never
  // steers the unit, so one numbering covers every payload.
  logic [SEQ_W-1:0] written_q;

  assign beat.valid     = beat_valid;
  assign beat.mlse      = beat_mlse;
  assign beat.rel       = beat_rel;
  assign beat.data      = DATA_W'(written_q);
  assign csr.lane_en    = lane_en;
  assign csr.out_en     = out_en;
  assign csr.locked     = locked;
  assign csr.drop_clear = drop_clear;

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
  logic                              offered;
  logic                              push;
  logic                              accept;
  logic                              stall;
  logic                              start;
  logic                              gap_next;
  logic [   SEQ_W-1:0]               accepted_q;
  logic [SEQ_SIZE-1:0]               gap_expect_q;
  logic                              gap_due_q;
  logic                              active_q;
  logic [ STALL_W-1:0]               stalls_q;
  logic [ COUNT_W-1:0]               drops_q;
  logic                              counted_q;
  logic                              kept_q;
  logic [   SEQ_W-1:0]               outstanding;

  assign offered     = beat_valid && csr.out_active;
  assign push        = offered && !csr.out_drop;
  assign accept      = m_axis_tvalid && m_axis_tready;
  assign stall       = m_axis_tvalid && !m_axis_tready;
  assign start       = csr.out_active && !active_q;
  assign gap_next    = gap_due_q || start;
  assign outstanding = written_q - accepted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q  <= '0;
      accepted_q <= '0;
      gap_due_q  <= 1'b1;
      active_q   <= 1'b0;
      stalls_q   <= '0;
    end else begin
      if (push) begin
        written_q               <= written_q + 1'b1;
        gap_expect_q[written_q] <= gap_next;
      end
      if (accept) begin
        accepted_q <= accepted_q + 1'b1;
      end

      if (push) begin
        gap_due_q <= 1'b0;
      end else if (csr.out_drop || start) begin
        gap_due_q <= 1'b1;
      end

      active_q <= csr.out_active;
      if (start) begin
        stalls_q <= STALL_W'(stall);
      end else if (stall && stalls_q != '1) begin
        stalls_q <= stalls_q + 1'b1;
      end
    end
  end

  // Drop counter one cycle back
  always_ff @(posedge clk) begin
    drops_q   <= csr.out_drops;
    counted_q <= rst_n && !drop_clear && csr.out_drop && (csr.out_drops != '1);
    kept_q    <= rst_n && !drop_clear && !csr.out_drop;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (started_q && rst_n) begin

      // Written beats leave once each and in order
      if (accept) begin
        assert (m_axis_tdata == DATA_W'(accepted_q));
      end
      assert (m_axis_tvalid == (outstanding != '0));
      assert (int'(outstanding) <= OUT_FIFO_DEPTH + 1);

      // Within the sink contract nothing is dropped
      if (csr.out_drop) begin
        assert (int'(stalls_q) + int'(stall) > OUT_FIFO_DEPTH);
      end

      // Gap on the first beat written after a drop, a start or rst_n
      if (accept) begin
        assert (m_axis_tuser[GAP_BIT] == gap_expect_q[accepted_q]);
      end
    end
  end

  // Every drop is counted once
  always_comb begin
    if (started_q && counted_q) begin
      assert (csr.out_drops == drops_q + 1'b1);
    end
    if (started_q && kept_q) begin
      assert (csr.out_drops == drops_q);
    end
  end

endmodule
