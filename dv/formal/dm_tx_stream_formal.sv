// =============================================================================
// dm_tx_stream_formal.sv : accepted beats and fill vectors into the symbols
// =============================================================================

module dm_tx_stream_formal
  import dm_tx_pkg::*;
#(
    parameter int LANES = 32
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    run,
    input tx_source_e              source,
    input logic                    s_axis_tvalid,
    input logic [TX_PATTERN_W-1:0] pattern,
    input logic [  PRBS_ORDER-1:0] seed
);

  localparam int SEQ_W  = 4;
  localparam int SYM_AT = 5;

  typedef enum logic [1:0] {
    KIND_BEAT,
    KIND_FILL,
    KIND_PATTERN,
    KIND_PRBS
  } kind_e;

  typedef struct packed {
    logic             valid;
    kind_e            kind;
    logic [SEQ_W-1:0] beat;
  } slot_t;

  // ---------------------------------------------------------------------------
  // Stream input and encoder
  // ---------------------------------------------------------------------------
  dm_tx_csr_if csr ();
  dm_tx_slot_if #(.LANES(LANES)) slot ();
  dm_tx_sym_if #(.LANES(LANES)) symbols ();

  logic               s_axis_tready;
  logic [2*LANES-1:0] s_axis_tdata;

  dm_tx_stream_in #(
      .LANES(LANES)
  ) u_stream_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .csr          (csr),
      .slot         (slot)
  );

  dm_tx_encoder #(
      .LANES(LANES)
  ) u_encoder (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .slot (slot),
      .sym  (symbols)
  );

  assign csr.run      = run;
  assign csr.source   = source;
  assign csr.precode  = 1'b0;
  assign csr.pattern  = pattern;
  assign csr.seed     = seed;
  assign csr.ffe_set  = '0;
  assign csr.pd_table = '0;

  // Every beat carries its own sequence number
  logic [SEQ_W-1:0] beat_q;

  assign s_axis_tdata = (2 * LANES)'(beat_q);

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  logic                    up_q = 1'b0;
  logic [TX_PATTERN_W-1:0] pattern_q;
  logic [  PRBS_ORDER-1:0] seed_q;

  always_ff @(posedge clk) begin
    up_q      <= 1'b1;
    pattern_q <= pattern;
    seed_q    <= seed;
  end

  always_comb begin
    if (!up_q) begin
      assume (!rst_n);
    end else begin
      assume (pattern == pattern_q && seed == seed_q);
    end
    if (!rst_n) begin
      assume (!run);
    end
    assume (source != tx_source_e'(2'd3));
    assume (seed != '0);
  end

  // ---------------------------------------------------------------------------
  // Reference slots
  // ---------------------------------------------------------------------------
  logic       accept;
  logic       data_mode;
  logic       switch_in;
  logic       started_now;
  logic       underflow;
  slot_t      entering;
  tx_source_e source_q;
  logic       started_q;
  logic       underflow_q;

  slot_t [SYM_AT-1:0] flight_q;

  assign accept      = s_axis_tvalid && run;
  assign data_mode   = source == TX_SOURCE_STREAM;
  assign switch_in   = data_mode && source_q != TX_SOURCE_STREAM;
  assign started_now = started_q && !switch_in;
  assign underflow   = run && data_mode && !s_axis_tvalid && started_now;

  always_comb begin
    entering       = '0;
    entering.valid = run && (!data_mode || accept || underflow);
    entering.beat  = beat_q;
    if (!data_mode) begin
      entering.kind = (source == TX_SOURCE_PRBS) ? KIND_PRBS : KIND_PATTERN;
    end else begin
      entering.kind = accept ? KIND_BEAT : KIND_FILL;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (accept) begin
      beat_q <= beat_q + 1'b1;
    end

    source_q    <= source;
    underflow_q <= underflow;
    if (!run) begin
      started_q <= 1'b0;
    end else if (data_mode) begin
      started_q <= started_now || accept;
    end

    // A slot survives only while the lane runs
    flight_q[0] <= entering;
    for (int i = 1; i < SYM_AT; i++) begin
      flight_q[i]       <= flight_q[i-1];
      flight_q[i].valid <= flight_q[i-1].valid && run;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected symbols
  // ---------------------------------------------------------------------------
  function automatic logic [SYM_W-1:0] gray_symbol(input logic [1:0] bits);
    case (bits)
      2'b00:   return 2'd0;
      2'b01:   return 2'd1;
      2'b11:   return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  function automatic logic [LANES-1:0][SYM_W-1:0] vector_symbols(input logic [2*LANES-1:0] bits);
    logic [LANES-1:0][SYM_W-1:0] symbols_out;
    for (int p = 0; p < LANES; p++) begin
      symbols_out[p] = gray_symbol(bits[2*p+:2]);
    end
    return symbols_out;
  endfunction

  slot_t                       leaving;
  logic [LANES-1:0][SYM_W-1:0] expected;

  assign leaving = flight_q[SYM_AT-1];

  always_comb begin
    if (leaving.kind == KIND_BEAT) begin
      expected = vector_symbols((2 * LANES)'(leaving.beat));
    end else begin
      expected = vector_symbols({(2 * LANES / TX_PATTERN_W){pattern}});
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (up_q) begin

      // Handshake and stream events one cycle after the slot
      assert (s_axis_tready == run);
      assert (csr.started == started_q);
      assert (csr.underflow == underflow_q);
      assert (slot.fill == underflow_q);

      // Every beat is sent once, in order and 5 cycles after acceptance, and
      // every other vector is a fill, pattern or PRBS vector
      assert (symbols.valid == leaving.valid);
      if (leaving.valid && leaving.kind != KIND_PRBS) begin
        assert (symbols.sym == expected);
      end
    end
  end

endmodule
