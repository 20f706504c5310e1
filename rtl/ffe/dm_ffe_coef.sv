// =============================================================================
// dm_ffe_coef.sv : coefficient banks, ownership and commit arbiter
// =============================================================================

module dm_ffe_coef
  import dm_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               presetn,
           dm_coef_host_if.ffe host,
           dm_coef_if.ffe      loops,
    output coef_set_t          active_set
);

  localparam int INDEX_W = CURSOR_W + 1;
  localparam int CURSOR_INDEX = TAPS;
  localparam int COMMIT_COUNT_W = 16;

  // ---------------------------------------------------------------------------
  // Identity set and word writes
  // ---------------------------------------------------------------------------
  function automatic coef_set_t identity_set();
    coef_set_t set;
    set         = '0;
    set.coef[0] = COEF_W'(1 << COEF_FRAC);
    return set;
  endfunction

  function automatic coef_set_t write_word(coef_set_t set, logic [INDEX_W-1:0] index,
                                           logic [COEF_W-1:0] data);
    coef_set_t result;
    result = set;
    if (index == INDEX_W'(CURSOR_INDEX)) begin
      result.cursor = data[CURSOR_W-1:0];
    end else if (index < INDEX_W'(CURSOR_INDEX)) begin
      result.coef[index[CURSOR_W-1:0]] = data;
    end
    return result;
  endfunction

  coef_set_t                        active_q;
  coef_set_t                        shadow_q;
  coef_set_t                        staging_q;
  coef_set_t   [       PRESETS-1:0] preset_q;
  coef_set_t                        readback_q;
  coef_owner_e                      owner_q;
  commit_src_e                      last_src_q;
  logic        [COMMIT_COUNT_W-1:0] count_q;

  logic                             pend_seq_q;
  logic                             pend_host_q;
  logic                             pend_adapt_q;
  logic                             done_q;
  commit_src_e                      src_q;
  logic                             reload_q;
  logic                             cancel_q;
  logic                             running_q;

  logic                             lane_up;
  logic                             pending;
  logic                             owner_host;
  logic                             adapt_allowed;
  logic                             host_shadow_wr;
  logic                             adapt_shadow_wr;
  logic                             owner_change;
  logic                             handover;
  logic                             want_preset;
  logic                             want_seq;
  logic                             want_host;
  logic                             want_adapt;
  logic                             adapt_dropped;
  commit_src_e                      winner;

  // ---------------------------------------------------------------------------
  // Request qualification
  // ---------------------------------------------------------------------------
  // The register file refuses host requests that break ownership, meet rst_n
  // or come while the sequencer holds the bank. They are qualified again here
  // so a stray strobe changes nothing.
  assign lane_up = rst_n && presetn;
  assign owner_host = (owner_q == OWNER_HOST);
  assign adapt_allowed = (owner_q == OWNER_ADAPT) && loops.adapt_enable;

  assign host_shadow_wr = presetn && host.wr_shadow && owner_host;
  assign adapt_shadow_wr = lane_up && loops.adapt_wr && adapt_allowed;

  assign pending = pend_seq_q || pend_host_q || pend_adapt_q;
  assign owner_change = presetn && host.owner_wr && !pending &&
                           ((host.owner_req == OWNER_HOST) || (host.owner_req == OWNER_ADAPT));
  assign handover = owner_change && owner_host && (host.owner_req == OWNER_ADAPT);

  assign want_preset = lane_up && loops.seq_preset;
  assign want_seq = lane_up && (loops.seq_shadow || pend_seq_q);
  assign want_host = lane_up && ((host.commit && owner_host && !loops.seq_hold) || pend_host_q);
  assign want_adapt = lane_up && adapt_allowed && (loops.adapt_commit || pend_adapt_q);

  // ---------------------------------------------------------------------------
  // Commit arbiter
  // ---------------------------------------------------------------------------
  always_comb begin
    if (want_preset) begin
      winner = COMMIT_SEQ_PRESET;
    end else if (want_seq) begin
      winner = COMMIT_SEQ_SHADOW;
    end else if (want_host) begin
      winner = COMMIT_HOST;
    end else if (want_adapt) begin
      winner = COMMIT_ADAPT;
    end else begin
      winner = COMMIT_NONE;
    end
  end

  // An adaptation commit is dropped when a preset load cancels it or when
  // ownership or the sequencer permission is gone by its turn.
  assign adapt_dropped = lane_up &&
                         ((want_adapt && want_preset) ||
                          (!adapt_allowed && (loops.adapt_commit || pend_adapt_q)));

  always_ff @(posedge clk) begin
    if (!lane_up || want_preset) begin
      pend_seq_q   <= 1'b0;
      pend_host_q  <= 1'b0;
      pend_adapt_q <= 1'b0;
    end else begin
      pend_seq_q   <= want_seq && (winner != COMMIT_SEQ_SHADOW);
      pend_host_q  <= want_host && (winner != COMMIT_HOST);
      pend_adapt_q <= want_adapt && (winner != COMMIT_ADAPT);
    end
  end

  // ---------------------------------------------------------------------------
  // Event pulses
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!lane_up) begin
      done_q   <= 1'b0;
      src_q    <= COMMIT_NONE;
      reload_q <= 1'b0;
      cancel_q <= 1'b0;
    end else begin
      done_q   <= (winner != COMMIT_NONE);
      src_q    <= winner;
      reload_q <= ((winner != COMMIT_NONE) && (winner != COMMIT_ADAPT)) || handover || !running_q;
      cancel_q <= adapt_dropped;
    end
  end

  // Low in the first cycle after rst_n, which reloads the accumulators
  always_ff @(posedge clk) begin
    running_q <= rst_n;
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!presetn) begin
      active_q  <= identity_set();
      shadow_q  <= identity_set();
      staging_q <= identity_set();
      for (int i = 0; i < PRESETS; i++) begin
        preset_q[i] <= dm_preset_pkg::PRESET_RESET[i];
      end
    end else begin
      if (winner == COMMIT_SEQ_PRESET) begin
        active_q <= preset_q[loops.seq_index];
      end else if (winner != COMMIT_NONE) begin
        active_q <= shadow_q;
      end

      if (host_shadow_wr) begin
        shadow_q <= write_word(shadow_q, host.wr_index, host.wr_data);
      end else if (adapt_shadow_wr) begin
        shadow_q <= write_word(shadow_q, loops.adapt_index, loops.adapt_data);
      end

      if (host.wr_staging) begin
        staging_q <= write_word(staging_q, host.wr_index, host.wr_data);
      end

      if (rst_n && host.publish) begin
        preset_q[host.publish_index] <= staging_q;
      end
    end
  end

  // The selected preset is registered for the register file, so its read
  // path starts at a flip-flop. It trails a publish or a select change by one
  // cycle, which no APB access can see.
  always_ff @(posedge clk) begin
    if (!presetn) begin
      readback_q <= dm_preset_pkg::PRESET_RESET[0];
    end else begin
      readback_q <= preset_q[host.preset_sel];
    end
  end

  // ---------------------------------------------------------------------------
  // Owner and commit record
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!presetn) begin
      owner_q    <= OWNER_HOST;
      last_src_q <= COMMIT_NONE;
      count_q    <= '0;
    end else begin
      if (owner_change) begin
        owner_q <= host.owner_req;
      end
      if (winner != COMMIT_NONE) begin
        last_src_q <= winner;
        count_q    <= count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign active_set         = active_q;

  assign host.owner         = owner_q;
  assign host.pending       = pending;
  assign host.last_src      = last_src_q;
  assign host.commit_count  = count_q;
  assign host.commit_done   = done_q;
  assign host.active        = active_q;
  assign host.shadow        = shadow_q;
  assign host.staging       = staging_q;
  assign host.preset        = readback_q;

  assign loops.owner        = owner_q;
  assign loops.commit_done  = done_q;
  assign loops.commit_src   = src_q;
  assign loops.adapt_cancel = cancel_q;
  assign loops.reload       = reload_q;
  assign loops.active       = active_q;

endmodule
