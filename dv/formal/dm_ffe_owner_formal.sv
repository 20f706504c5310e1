// =============================================================================
// dm_ffe_owner_formal.sv : one owner of the shadow bank at a time
// =============================================================================

module dm_ffe_owner_formal
  import dm_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             presetn,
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

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  dm_coef_host_if host ();
  dm_coef_if loops ();
  coef_set_t active_set;

  dm_ffe_coef u_unit (
      .clk       (clk),
      .rst_n     (rst_n),
      .presetn   (presetn),
      .host      (host),
      .loops     (loops),
      .active_set(active_set)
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
  // Start in reset
  // ---------------------------------------------------------------------------
  logic started_q = 1'b0;
  logic up_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    up_q      <= started_q;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n && !presetn);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Host strobes come from APB access phases, which are never in two
  // consecutive cycles, and one access names one register (COMMIT and
  // PUBLISH share COEF_CMD). The sequencer asks for a shadow commit only
  // under host ownership. Host commits under hold are left free, because the
  // unit must drop them itself.
  logic host_access;
  logic host_access_q;

  assign host_access = host_wr_shadow || host_wr_staging || host_commit || host_publish ||
                       host_owner_wr;

  always_ff @(posedge clk) begin
    host_access_q <= started_q && host_access;
  end

  always_comb begin
    assume (!(host_access && host_access_q));
    assume (int'(host_wr_shadow) + int'(host_wr_staging) + int'(host_commit || host_publish) +
            int'(host_owner_wr) <= 1);
    if (seq_shadow) begin
      assume (host.owner == OWNER_HOST);
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // One word written into a set: taps 0 to 31, then the cursor
  function automatic coef_set_t written(input coef_set_t set, input logic [CURSOR_W:0] index,
                                        input logic [COEF_W-1:0] data);
    coef_set_t result;
    result = set;
    if (int'(index) == TAPS) begin
      result.cursor = data[CURSOR_W-1:0];
    end else if (int'(index) < TAPS) begin
      result.coef[index[CURSOR_W-1:0]] = data;
    end
    return result;
  endfunction

  logic lane_up;
  logic owner_host;
  logic owner_adapt;
  logic adapt_allowed;

  assign lane_up       = rst_n && presetn;
  assign owner_host    = (host.owner == OWNER_HOST);
  assign owner_adapt   = (host.owner == OWNER_ADAPT);
  assign adapt_allowed = owner_adapt && adapt_enable;

  logic        presetn_q;
  coef_owner_e owner_q;
  coef_set_t   shadow_expect_q;
  logic        host_commit_q;
  logic        adapt_commit_q;
  logic        request_q;
  logic        owner_change_q;
  logic        preset_load_q;
  logic        adapt_pending_q;
  logic        host_only_q;
  logic        hold_quiet_q;
  logic        quiet_after_load_q;

  always_ff @(posedge clk) begin
    presetn_q <= presetn;
    owner_q   <= host.owner;

    // The owner alone writes the shadow bank
    if (owner_host && host_wr_shadow) begin
      shadow_expect_q <= written(host.shadow, host_wr_index, host_wr_data);
    end else if (lane_up && adapt_allowed && adapt_wr) begin
      shadow_expect_q <= written(host.shadow, adapt_index, adapt_data);
    end else begin
      shadow_expect_q <= host.shadow;
    end

    // Commits each source may make in this cycle, with a host strobe under
    // hold counting for nothing
    host_commit_q <= lane_up && owner_host && ((host_commit && !seq_hold) || host.pending);
    adapt_commit_q <= lane_up && adapt_allowed && (adapt_commit || host.pending);
    request_q      <= lane_up && (seq_preset || seq_shadow ||
                                  (owner_host && host_commit && !seq_hold) ||
                                  (adapt_allowed && adapt_commit) || host.pending);

    owner_change_q <= presetn && host_owner_wr && !host.pending &&
                      (host_owner_req inside {OWNER_HOST, OWNER_ADAPT});

    preset_load_q <= lane_up && seq_preset;
    adapt_pending_q <= lane_up && adapt_allowed && (adapt_commit || u_unit.pend_adapt_q);
    host_only_q        <= lane_up && owner_host && host_commit && !host.pending &&
                          !seq_preset && !seq_shadow;
    quiet_after_load_q <= preset_load_q && lane_up && !seq_preset && !seq_shadow &&
                          !host_commit && !adapt_commit;
    hold_quiet_q       <= lane_up && seq_hold && !host.pending && !seq_preset && !seq_shadow &&
                          !(adapt_allowed && adapt_commit);
  end

  // Preset list as presetn and publishes leave it, and the set a preset load
  // copies from it
  coef_set_t [PRESETS-1:0] preset_expect_q;
  coef_set_t               loaded_q;
  coef_set_t               readback_q;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      for (int i = 0; i < PRESETS; i++) begin
        preset_expect_q[i] <= dm_preset_pkg::PRESET_RESET[i];
      end
    end else if (rst_n && host_publish) begin
      preset_expect_q[publish_index] <= host.staging;
    end
    loaded_q   <= preset_expect_q[seq_index];
    readback_q <= !presetn ? dm_preset_pkg::PRESET_RESET[0] : preset_expect_q[preset_sel];
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (up_q) begin

      // A publish writes exactly the preset its index names, and the readback
      // shows the selected one a cycle later
      assert (u_unit.preset_q == preset_expect_q);
      assert (host.preset == readback_q);
    end
  end

  always_comb begin
    if (up_q && presetn_q) begin

      // Shadow writes follow the owner, never both sources
      assert (host.shadow == shadow_expect_q);

      // Owner changes only on an accepted request with nothing pending
      if (host.owner != owner_q) begin
        assert (owner_change_q);
      end

      // Commits by source follow the owner and the sequencer permission
      if (host.commit_done) begin
        assert (request_q);
      end
      if (host.commit_done && loops.commit_src == COMMIT_HOST) begin
        assert (host_commit_q && owner_q == OWNER_HOST);
      end
      if (host.commit_done && loops.commit_src == COMMIT_ADAPT) begin
        assert (adapt_commit_q && owner_q == OWNER_ADAPT);
      end

      // A preset load cancels every other commit, pending or not
      if (preset_load_q) begin
        assert (host.commit_done && loops.commit_src == COMMIT_SEQ_PRESET);
        assert (!host.pending);
        assert (host.active == loaded_q);
      end
      if (preset_load_q && adapt_pending_q) begin
        assert (loops.adapt_cancel);
      end
      if (quiet_after_load_q) begin
        assert (!host.commit_done);
      end

      // A host commit alone is never left pending
      if (host_only_q) begin
        assert (!host.pending);
      end

      // Under hold with nothing pending a host strobe changes nothing
      if (hold_quiet_q) begin
        assert (!host.commit_done);
        assert (!host.pending);
      end
    end
  end

endmodule
