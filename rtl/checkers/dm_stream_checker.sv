// =============================================================================
// dm_stream_checker.sv : output stream handshake and FIFO assertions
// =============================================================================

module dm_stream_checker
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                m_axis_tvalid,
    input logic                                m_axis_tready,
    input logic [                 2*LANES-1:0] m_axis_tdata,
    input logic [    LANES+TUSER_STATUS_W-1:0] m_axis_tuser,
    input logic                                writing,
    input logic                                push,
    input logic                                drop,
    input logic                                pop,
    input logic                                fill,
    input logic [$clog2(OUT_FIFO_DEPTH+1)-1:0] stored,
    input logic [  3*LANES+TUSER_STATUS_W-1:0] incoming,
    input logic [               OUT_OCC_W-1:0] occupancy,
    input logic                                drop_clear,
    input logic [                 COUNT_W-1:0] out_drops
);

  localparam int DATA_W = 2 * LANES;
  localparam int BEAT_W = 3 * LANES + TUSER_STATUS_W;
  localparam int CAPACITY = OUT_FIFO_DEPTH + 1;
  localparam int MODEL_SIZE = 8;
  localparam int MODEL_W = $clog2(MODEL_SIZE);
  localparam int STALL_W = 8;
  localparam int GAP_BIT = DATA_W + LANES + TUSER_GAP;
  localparam int LOCK_BIT = DATA_W + LANES + TUSER_LOCK;

  logic              accept;
  logic              stall;
  logic [BEAT_W-1:0] port_beat;

  assign accept    = m_axis_tvalid && m_axis_tready;
  assign stall     = m_axis_tvalid && !m_axis_tready;
  assign port_beat = {m_axis_tuser, m_axis_tdata};

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) stall |=> m_axis_tvalid)
  else $error("tvalid withdrawn before its handshake");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stall |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ))
  else $error("payload changed while stalled");

  // ---------------------------------------------------------------------------
  // FIFO bounds
  // ---------------------------------------------------------------------------
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(stored) <= OUT_FIFO_DEPTH && !(fill && !pop && int'(stored) == OUT_FIFO_DEPTH))
  else $error("output FIFO overflow");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> stored != '0)
  else $error("output FIFO underflow");

  a_head_on_port :
  assert property (@(posedge clk) disable iff (!rst_n) stored != '0 |-> m_axis_tvalid)
  else $error("beats wait while the port is empty");

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(occupancy) == int'(stored) + int'(m_axis_tvalid) && int'(occupancy) <= CAPACITY)
  else $error("occupancy does not match the FIFO");

  // ---------------------------------------------------------------------------
  // Order and delivery
  // ---------------------------------------------------------------------------
  // Every written beat enters a reference queue, and every accepted beat must
  // be the oldest one in it.
  logic [MODEL_SIZE-1:0][BEAT_W-1:0] model;
  logic [   MODEL_W-1:0]             model_head;
  logic [   MODEL_W-1:0]             model_tail;
  logic [     MODEL_W:0]             model_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_head  <= '0;
      model_tail  <= '0;
      model_count <= '0;
    end else begin
      if (push) begin
        model[model_tail] <= incoming;
        model_tail        <= model_tail + 1'b1;
      end
      if (accept) begin
        model_head <= model_head + 1'b1;
      end
      model_count <= model_count + (MODEL_W + 1)'(push) - (MODEL_W + 1)'(accept);
    end
  end

  a_delivered_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> model_count != '0 && port_beat == model[model_head])
  else $error("accepted beat is not the oldest written beat");

  a_model_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(model_count) == int'(occupancy))
  else $error("written beats and FIFO occupancy disagree");

  // ---------------------------------------------------------------------------
  // Sink contract
  // ---------------------------------------------------------------------------
  // Stall cycles are counted from the start of each writing period. A drop is
  // legal only once the sink has used up OUT_FIFO_DEPTH of them.
  logic               writing_q;
  logic [STALL_W-1:0] stalls;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writing_q <= 1'b0;
      stalls    <= '0;
    end else begin
      writing_q <= writing;
      if (writing && !writing_q) begin
        stalls <= '0;
      end else if (stall && stalls != '1) begin
        stalls <= stalls + 1'b1;
      end
    end
  end

  a_no_drop_in_contract :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> int'(stalls) >= OUT_FIFO_DEPTH)
  else $error("beat dropped within the sink contract");

  a_drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    drop |-> int'(stored) == OUT_FIFO_DEPTH && !m_axis_tready)
  else $error("beat dropped with room in the FIFO");

  // ---------------------------------------------------------------------------
  // Gap and lock marking
  // ---------------------------------------------------------------------------
  logic gap_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_due <= 1'b1;
    end else if (push) begin
      gap_due <= 1'b0;
    end else if (drop || (writing && !writing_q)) begin
      gap_due <= 1'b1;
    end
  end

  a_gap_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> incoming[GAP_BIT] == (gap_due || (writing && !writing_q)))
  else $error("gap bit wrong on a written beat");

  a_unlocked_unreliable :
  assert property (@(posedge clk) disable iff (!rst_n)
    push && !incoming[LOCK_BIT] |-> incoming[DATA_W+:LANES] == '0)
  else $error("reliability flag set while unlocked");

  // ---------------------------------------------------------------------------
  // Drop count
  // ---------------------------------------------------------------------------
  // The stream testbench deposits the counter near its limit, so only the
  // step of a drop is checked here. The formal proof also checks that the
  // count holds without a drop.
  a_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
    drop && !drop_clear && out_drops != '1 |=> out_drops == $past(out_drops) + 1'b1)
  else $error("drop not counted");

  // Cover points
  // ---------------------------------------------------------------------------

  logic dropped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped_q <= 1'b0;
    end else if (drop) begin
      dropped_q <= 1'b1;
    end else if (push) begin
      dropped_q <= 1'b0;
    end
  end

  c_stream_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(stored) == OUT_FIFO_DEPTH);

  c_stream_drop_gap :
  cover property (@(posedge clk) disable iff (!rst_n) push && dropped_q && incoming[GAP_BIT]);

  c_stream_drain :
  cover property (@(posedge clk) disable iff (!rst_n) !writing && accept);

endmodule

bind dm_stream_out dm_stream_checker #(
    .LANES(LANES)
) u_stream_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .writing      (writing),
    .push         (push),
    .drop         (drop),
    .pop          (pop),
    .fill         (fill),
    .stored       (stored),
    .incoming     (incoming),
    .occupancy    (csr.out_occupancy),
    .drop_clear   (csr.drop_clear),
    .out_drops    (csr.out_drops)
);
