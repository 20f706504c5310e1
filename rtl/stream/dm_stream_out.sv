// =============================================================================
// dm_stream_out.sv : output FIFO and AXI4-Stream master
// =============================================================================

module dm_stream_out
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
           dm_beat_if.snk                              beat,
           dm_csr_if.stream                            csr,
    output logic                                       m_axis_tvalid,
    input  logic                                       m_axis_tready,
    output logic            [             2*LANES-1:0] m_axis_tdata,
    output logic            [LANES+TUSER_STATUS_W-1:0] m_axis_tuser
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  // The port register holds the head beat and OUT_FIFO_DEPTH entries wait
  // behind it.
  localparam int DATA_W = 2 * LANES;
  localparam int USER_W = LANES + TUSER_STATUS_W;
  localparam int BEAT_W = DATA_W + USER_W;
  localparam int SPARE = OUT_FIFO_DEPTH;
  localparam int PTR_W = $clog2(SPARE);
  localparam int SPARE_W = $clog2(SPARE + 1);

  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(SPARE - 1);
  localparam logic [SPARE_W-1:0] SPARE_FULL = SPARE_W'(SPARE);

  // ---------------------------------------------------------------------------
  // Write control
  // ---------------------------------------------------------------------------
  logic               enable;
  logic               active_q;
  logic               writing;
  logic               starting;
  logic               accept;
  logic               port_free;
  logic               full;
  logic               offered;
  logic               drop;
  logic               push;
  logic [SPARE_W-1:0] stored;
  logic               port_valid;

  // Writing starts only on an empty FIFO, so a drain in progress finishes
  // before beats of a new enable period are queued behind it.
  assign enable    = rst_n && csr.lane_en && csr.out_en;
  assign writing   = enable && (active_q || !port_valid);
  assign starting  = writing && !active_q;
  assign accept    = m_axis_tvalid && m_axis_tready;
  assign port_free = !port_valid || m_axis_tready;
  assign full      = stored == SPARE_FULL;
  assign offered   = writing && beat.valid;
  assign drop      = offered && full && !accept;
  assign push      = offered && !drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= writing;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat payload
  // ---------------------------------------------------------------------------
  logic              gap_pending;
  logic              gap;
  logic [USER_W-1:0] user;
  logic [BEAT_W-1:0] incoming;

  assign gap = gap_pending || starting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_pending <= 1'b1;
    end else if (push) begin
      gap_pending <= 1'b0;
    end else if (drop || starting) begin
      gap_pending <= 1'b1;
    end
  end

  always_comb begin
    user                   = '0;
    user[LANES-1:0]        = csr.locked ? beat.rel : '0;
    user[LANES+TUSER_LOCK] = csr.locked;
    user[LANES+TUSER_PATH] = beat.mlse;
    user[LANES+TUSER_GAP]  = gap;
  end

  assign incoming = {user, beat.data};

  // ---------------------------------------------------------------------------
  // Waiting entries
  // ---------------------------------------------------------------------------
  logic [SPARE-1:0][BEAT_W-1:0] store;
  logic [PTR_W-1:0]             rd_ptr;
  logic [PTR_W-1:0]             wr_ptr;
  logic                         pop;
  logic                         bypass;
  logic                         fill;

  assign pop    = port_free && stored != '0;
  assign bypass = port_free && stored == '0 && push;
  assign fill   = push && !bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr <= '0;
      wr_ptr <= '0;
      stored <= '0;
    end else begin
      if (pop) begin
        rd_ptr <= (rd_ptr == LAST_SLOT) ? '0 : rd_ptr + 1'b1;
      end
      if (fill) begin
        wr_ptr <= (wr_ptr == LAST_SLOT) ? '0 : wr_ptr + 1'b1;
      end
      stored <= stored + SPARE_W'(fill) - SPARE_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fill) begin
      store[wr_ptr] <= incoming;
    end
  end

  // ---------------------------------------------------------------------------
  // Port register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_valid   <= 1'b0;
      m_axis_tdata <= '0;
      m_axis_tuser <= '0;
    end else if (port_free) begin
      if (pop) begin
        port_valid                   <= 1'b1;
        {m_axis_tuser, m_axis_tdata} <= store[rd_ptr];
      end else if (push) begin
        port_valid                   <= 1'b1;
        {m_axis_tuser, m_axis_tdata} <= incoming;
      end else begin
        port_valid <= 1'b0;
      end
    end
  end

  // tvalid drops in the first cycle of rst_n, not one cycle later, so that
  // no handshake completes while the FIFO is being emptied.
  assign m_axis_tvalid = port_valid && rst_n;

  // ---------------------------------------------------------------------------
  // Status and drop counter
  // ---------------------------------------------------------------------------
  logic [COUNT_W:0] drops_sum;

  assign drops_sum = {1'b0, csr.out_drops} + 1'b1;

  // A clear in the cycle of a drop wins and the drop is not counted.
  always_ff @(posedge clk) begin
    if (!rst_n || csr.drop_clear) begin
      csr.out_drops <= '0;
    end else if (drop) begin
      csr.out_drops <= drops_sum[COUNT_W] ? '1 : drops_sum[COUNT_W-1:0];
    end
  end

  assign csr.out_drop      = drop;
  assign csr.out_active    = writing;
  assign csr.out_occupancy = OUT_OCC_W'(int'(stored) + int'(port_valid));

endmodule
