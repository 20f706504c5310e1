// =============================================================================
// dm_ffe_swap_formal.sv : one coefficient set per FFE vector
// =============================================================================

module dm_ffe_swap_formal
  import dm_pkg::*;
#(
    parameter int LANES = 32
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             presetn,
    input logic                             sample_valid,
    input logic                             host_wr_shadow,
    input logic                             host_wr_staging,
    input logic        [        CURSOR_W:0] host_wr_index,
    input logic        [        COEF_W-1:0] host_wr_data,
    input logic                             host_commit,
    input logic                             host_publish,
    input logic        [PRESET_INDEX_W-1:0] publish_index,
    input logic        [PRESET_INDEX_W-1:0] preset_sel,
    input logic                             host_owner_wr,
    input coef_owner_e                      host_owner_req,
    input logic                             adapt_wr,
    input logic        [        CURSOR_W:0] adapt_index,
    input logic        [        COEF_W-1:0] adapt_data,
    input logic                             adapt_commit,
    input logic                             adapt_enable,
    input logic                             seq_preset,
    input logic                             seq_shadow,
    input logic        [PRESET_INDEX_W-1:0] seq_index,
    input logic                             seq_hold
);

  localparam int DIGITS = SAMPLE_W / 2;
  localparam int MULT_W = COEF_W + 2;
  localparam int REACH = TAPS - 1;
  localparam int SPAN = LANES + REACH;
  localparam int SET_DELAY = INGRESS_LATENCY + APPLY_DELAY;
  localparam int TAG_COUNT = 3;
  localparam int UP_W = 4;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  dm_sample_if #(.LANES(LANES)) samples ();
  dm_ffe_if #(.LANES(LANES)) ffe_out ();
  dm_coef_host_if host ();
  dm_coef_if loops ();

  dm_ffe #(
      .LANES(LANES)
  ) u_unit (
      .clk    (clk),
      .rst_n  (rst_n),
      .presetn(presetn),
      .samples(samples),
      .ffe_out(ffe_out),
      .host   (host),
      .loops  (loops)
  );

  assign host.wr_shadow     = host_wr_shadow;
  assign host.wr_staging    = host_wr_staging;
  assign host.wr_index      = host_wr_index;
  assign host.wr_data       = host_wr_data;
  assign host.commit        = host_commit;
  assign host.publish       = host_publish;
  assign host.owner_wr      = host_owner_wr;
  assign host.owner_req     = host_owner_req;
  assign loops.adapt_wr     = adapt_wr;
  assign loops.adapt_index  = adapt_index;
  assign loops.adapt_data   = adapt_data;
  assign loops.adapt_commit = adapt_commit;
  assign loops.adapt_enable = adapt_enable;
  assign loops.seq_preset   = seq_preset;
  assign loops.seq_shadow   = seq_shadow;
  assign loops.seq_index    = seq_index;
  assign loops.seq_hold     = seq_hold;
  assign host.publish_index = publish_index;
  assign host.preset_sel    = preset_sel;

  // ---------------------------------------------------------------------------
  // Tagged samples
  // ---------------------------------------------------------------------------
  // Sample p of a vector is 1 + p + 32 * tag with the tag counting vectors
  // modulo 3, so a window entry names its vector and position. Zero marks an
  // entry that was invalid or cleared by rst_n.
  logic [1:0] tag_q;

  function automatic logic [SAMPLE_W-1:0] tag_sample(input logic [1:0] tag, input int position);
    return SAMPLE_W'(1 + position + 32 * tag);
  endfunction

  always_ff @(posedge clk) begin
    tag_q <= (tag_q == 2'(TAG_COUNT - 1)) ? 2'd0 : tag_q + 1'b1;
  end

  assign samples.valid = sample_valid;
  for (genvar p = 0; p < LANES; p++) begin : g_sample
    assign samples.sample[p] = tag_sample(tag_q, p);
  end

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n && !presetn && tag_q < 2'(TAG_COUNT));
    end
  end

  // ---------------------------------------------------------------------------
  // Reference history
  // ---------------------------------------------------------------------------
  logic                           up_q = 1'b0;
  logic                           lane_up_q;
  logic      [     UP_W-1:0]      preset_up_q;
  logic      [     UP_W-1:0]      running_q;
  coef_set_t [SET_DELAY-1:0]      active_delay_q;
  coef_set_t                      window_set_q;
  coef_set_t                      shadow_q;
  coef_set_t                      loaded_q;
  logic                           any_request_q;
  logic                           hold_quiet_q;
  logic                           preset_load_q;
  logic                           quiet_after_load_q;
  logic                           current_live_q;
  logic                           previous_live_q;
  logic      [          2:0]      entry_live_q;
  logic      [          2:0][1:0] entry_tag_q;

  always_ff @(posedge clk) begin
    up_q <= started_q;
    lane_up_q <= rst_n && presetn;
    preset_up_q <= !presetn ? '0 : (preset_up_q == '1) ? preset_up_q : preset_up_q + 1'b1;
    running_q <= !started_q ? '0 : (running_q == '1) ? running_q : running_q + 1'b1;
    active_delay_q <= {active_delay_q[SET_DELAY-2:0], host.active};
    window_set_q <= u_unit.window_set;
    shadow_q <= host.shadow;
    loaded_q <= u_unit.u_coef.preset_q[seq_index];
    any_request_q <= seq_preset || seq_shadow || host_commit || adapt_commit || host.pending;
    hold_quiet_q <= seq_hold && !host.pending;
    preset_load_q <= rst_n && presetn && seq_preset;
    quiet_after_load_q <= preset_load_q && rst_n && presetn &&
                          !(seq_preset || seq_shadow || host_commit || adapt_commit);

    // Vectors behind the window source one cycle back: the input, then the
    // two vectors before it, each cleared by rst_n on its way
    current_live_q <= rst_n && sample_valid;
    previous_live_q <= rst_n && current_live_q;
    entry_live_q <= {previous_live_q, current_live_q, sample_valid};
    entry_tag_q <= {entry_tag_q[1:0], tag_q};
  end

  // Source entry i of the window one cycle back, as the tags predict it
  function automatic logic [SAMPLE_W-1:0] expected_entry(input int index);
    if (index < REACH) begin
      return entry_live_q[2] ? tag_sample(entry_tag_q[2], LANES - REACH + index) : '0;
    end else if (index < REACH + LANES) begin
      return entry_live_q[1] ? tag_sample(entry_tag_q[1], index - REACH) : '0;
    end else begin
      return entry_live_q[0] ? tag_sample(entry_tag_q[0], index - REACH - LANES) : '0;
    end
  endfunction

  // Booth digits back to the sample
  function automatic logic signed [SAMPLE_W+1:0] digits_value(input logic [DIGITS-1:0] nonzero,
                                                              input logic [DIGITS-1:0][1:0] select);
    logic signed [SAMPLE_W+1:0] value;
    logic signed [SAMPLE_W+1:0] digit;
    value = '0;
    for (int i = 0; i < DIGITS; i++) begin
      digit = !nonzero[i] ? '0 : select[i][0] ? (SAMPLE_W + 2)'(2) : (SAMPLE_W + 2)'(1);
      if (select[i][1]) begin
        digit = -digit;
      end
      value = value + (digit <<< (2 * i));
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [SPAN-1:0] entry_ok;
  logic [TAPS-1:0] multiple_ok;

  for (genvar m = 0; m < SPAN; m++) begin : g_entry
    assign entry_ok[m] = digits_value(
        u_unit.nonzero[m], u_unit.select[m]
    ) == (SAMPLE_W + 2)'(expected_entry(
        m + int'(window_set_q.cursor)
    ));
  end

  for (genvar k = 0; k < TAPS; k++) begin : g_multiple
    logic signed [MULT_W-1:0] single;

    assign single = MULT_W'(signed'(window_set_q.coef[k]));
    assign multiple_ok[k] = (u_unit.multiple[k][0] == MULT_W'(single)) &&
                            (u_unit.multiple[k][1] == MULT_W'(single * 2)) &&
                            (u_unit.multiple[k][2] == MULT_W'(-single)) &&
                            (u_unit.multiple[k][3] == MULT_W'(-single * 2));
  end

  always_comb begin
    if (up_q) begin

      // Window and multiples of one vector come from one set
      assert (&multiple_ok);
      if (running_q >= UP_W'(3)) begin
        assert (&entry_ok);
      end

      // That set is the active bank of the cycle after the vector
      if (preset_up_q >= UP_W'(SET_DELAY)) begin
        assert (u_unit.window_set == active_delay_q[SET_DELAY-1]);
      end

      // A commit copies exactly one bank, decided in the cycle before, and a
      // preset load takes the preset its index names
      if (lane_up_q) begin
        if (!host.commit_done) begin
          assert (host.active == active_delay_q[0]);
        end else if (loops.commit_src == COMMIT_SEQ_PRESET) begin
          assert (host.active == loaded_q);
        end else begin
          assert (host.active == shadow_q);
          assert (loops.commit_src inside {COMMIT_SEQ_SHADOW, COMMIT_HOST, COMMIT_ADAPT});
        end
        if (host.commit_done) begin
          assert (any_request_q);
        end

        // Under hold a host commit needs one that was already pending
        if (hold_quiet_q) begin
          assert (!(host.commit_done && loops.commit_src == COMMIT_HOST));
        end
      end

      // A preset load wins and leaves nothing pending behind it
      if (preset_load_q) begin
        assert (host.commit_done && loops.commit_src == COMMIT_SEQ_PRESET);
        assert (!host.pending);
      end
      if (quiet_after_load_q) begin
        assert (!host.commit_done);
      end
    end
  end

endmodule
