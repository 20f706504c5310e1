// =============================================================================
// dm_ffe_checker.sv : FFE commit atomicity and request rules
// =============================================================================

module dm_ffe_checker
  import dm_pkg::*;
#(
    parameter int LANES     = LANE_WIDTH_DEFAULT,
    parameter int SET_DELAY = INGRESS_LATENCY + APPLY_DELAY,
    parameter int MULT_W    = COEF_W + 2
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    // Data path
    input logic                                           in_valid,
    input logic                                           out_valid,
    input logic      [    LANES-1:0][Y_W-1:0]             out_y,
    input coef_set_t                                      active_set,
    input coef_set_t [SET_DELAY-1:0]                      set_travel,
    input logic      [     TAPS-1:0][    3:0][MULT_W-1:0] multiple,

    // Host requests and bank state
    input logic                             host_wr_shadow,
    input logic                             host_commit,
    input logic                             host_publish,
    input logic        [PRESET_INDEX_W-1:0] publish_index,
    input logic        [PRESET_INDEX_W-1:0] preset_sel,
    input logic                             host_owner_wr,
    input coef_owner_e                      owner,
    input logic                             pending,
    input commit_src_e                      last_src,
    input logic        [              15:0] commit_count,
    input logic                             commit_done,
    input coef_set_t                        active,
    input coef_set_t                        shadow,
    input coef_set_t                        staging,
    input coef_set_t                        preset,
    input coef_set_t   [       PRESETS-1:0] presets,

    // Loop requests and events
    input logic                             adapt_wr,
    input logic                             adapt_commit,
    input logic                             adapt_enable,
    input logic                             seq_preset,
    input logic                             seq_shadow,
    input logic        [PRESET_INDEX_W-1:0] seq_index,
    input logic                             seq_hold,
    input commit_src_e                      commit_src,
    input logic                             adapt_cancel,
    input logic                             reload,
    input logic                             pend_host,
    input logic                             pend_adapt
);

  localparam int STAGES = FFE_LATENCY;

  logic      [STAGES-1:0]                  running_q;
  logic                                    lane_up;
  logic                                    owner_host;
  logic                                    adapt_allowed;
  logic                                    host_eligible;
  logic                                    adapt_eligible;
  logic                                    any_request;
  coef_set_t                               preset_loaded;
  coef_set_t                               preset_selected;
  logic      [  TAPS-1:0][3:0][MULT_W-1:0] multiple_expect;

  assign lane_up         = rst_n && presetn;
  assign owner_host      = (owner == OWNER_HOST);
  assign adapt_allowed   = (owner == OWNER_ADAPT) && adapt_enable;
  assign host_eligible   = host_commit && owner_host && !seq_hold;
  assign adapt_eligible  = adapt_commit && adapt_allowed;
  assign any_request     = seq_preset || seq_shadow || host_eligible || adapt_eligible;
  assign preset_loaded   = presets[seq_index];
  assign preset_selected = presets[preset_sel];

  // ---------------------------------------------------------------------------
  // Refused host requests never reach the unit
  // ---------------------------------------------------------------------------
  a_host_commit_owner :
  assert property (@(posedge clk) disable iff (!presetn) host_commit |-> owner_host && rst_n);

  a_host_shadow_owner :
  assert property (@(posedge clk) disable iff (!presetn) host_wr_shadow |-> owner_host);

  a_host_publish_reset :
  assert property (@(posedge clk) disable iff (!presetn) host_publish |-> rst_n);

  a_owner_change_pending :
  assert property (@(posedge clk) disable iff (!presetn) host_owner_wr |-> !pending);

  // ---------------------------------------------------------------------------
  // One set per vector
  // ---------------------------------------------------------------------------
  // The set enters the pipeline from the active bank and moves one stage per
  // cycle, so every output position of a vector sees the same set.
  a_set_enters :
  assert property (@(posedge clk) presetn |=> set_travel[0] == $past(active_set));

  for (genvar s = 1; s < SET_DELAY; s++) begin : g_travel
    a_set_moves :
    assert property (@(posedge clk) presetn |=> set_travel[s] == $past(set_travel[s-1]));
  end

  for (genvar k = 0; k < TAPS; k++) begin : g_multiple
    logic signed [MULT_W-1:0] single;

    assign single                = MULT_W'(signed'(set_travel[SET_DELAY-1].coef[k]));
    assign multiple_expect[k][0] = single;
    assign multiple_expect[k][1] = single * 2;
    assign multiple_expect[k][2] = -single;
    assign multiple_expect[k][3] = -single * 2;
  end

  a_multiples_follow_set :
  assert property (@(posedge clk) presetn |=> multiple == $past(multiple_expect));

  // ---------------------------------------------------------------------------
  // Commits at boundaries, one at a time
  // ---------------------------------------------------------------------------
  a_active_needs_commit :
  assert property (@(posedge clk) presetn |=> (active == $past(active)) || commit_done);

  a_commit_record :
  assert property (@(posedge clk) presetn |=> commit_done == (commit_count != $past(commit_count)));

  a_commit_source :
  assert property (@(posedge clk) disable iff (!presetn)
      commit_done |-> (commit_src != COMMIT_NONE) && (last_src == commit_src));

  a_reload_after_commit :
  assert property (@(posedge clk) disable iff (!presetn)
      commit_done && (commit_src != COMMIT_ADAPT) |-> reload);

  a_no_reload_in_reset :
  assert property (@(posedge clk) !rst_n |=> !reload);

  // ---------------------------------------------------------------------------
  // Refused and cancelled requests change nothing
  // ---------------------------------------------------------------------------
  a_no_request_no_commit :
  assert property (@(posedge clk) !(lane_up && (any_request || pending)) |=> !commit_done);

  a_cancel_not_commit :
  assert property (@(posedge clk) disable iff (!presetn)
      adapt_cancel |-> !(commit_done && (commit_src == COMMIT_ADAPT)));

  a_shadow_needs_owner :
  assert property (@(posedge clk) presetn |=> (shadow == $past(
      shadow
  )) || $past(
      host_wr_shadow && owner_host
  ) || $past(
      lane_up && adapt_wr && adapt_allowed
  ));

  for (genvar i = 0; i < PRESETS; i++) begin : g_preset
    a_preset_needs_publish :
    assert property (@(posedge clk) presetn |=> (presets[i] == $past(
        presets[i]
    )) || $past(
        host_publish && rst_n && (publish_index == i)
    ));

    a_publish_takes_staging :
    assert property (@(posedge clk) presetn && rst_n && host_publish && (publish_index == i) |=>
        presets[i] == $past(
        staging
    ));
  end

  a_readback_select :
  assert property (@(posedge clk) presetn |=> preset == $past(preset_selected));

  // ---------------------------------------------------------------------------
  // Bank hold
  // ---------------------------------------------------------------------------
  // A host commit strobe under hold is dropped, so only a commit that was
  // already pending can still complete.
  a_hold_blocks_host :
  assert property (@(posedge clk) lane_up && seq_hold && !pend_host |=>
      !(commit_done && (commit_src == COMMIT_HOST)) && !pend_host);

  // ---------------------------------------------------------------------------
  // Preset load
  // ---------------------------------------------------------------------------
  a_preset_wins :
  assert property (@(posedge clk) lane_up && seq_preset |=>
      commit_done && (commit_src == COMMIT_SEQ_PRESET) && !pending &&
      (active == $past(
      preset_loaded
  )));

  a_preset_cancels_adapt :
  assert property (@(posedge clk) lane_up && seq_preset && adapt_allowed &&
      (adapt_commit || pend_adapt) |=> adapt_cancel);

  a_loser_stays_pending :
  assert property (@(posedge clk) lane_up && !seq_preset &&
      (seq_shadow && (host_eligible || adapt_eligible)) |=> pending);

  a_reset_clears_pending :
  assert property (@(posedge clk) !rst_n |=> !pending);

  // ---------------------------------------------------------------------------
  // Output vectors
  // ---------------------------------------------------------------------------
  a_invalid_output_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid |-> (out_y == '0));

  // Cycles with rst_n high, so the latency is checked once the pipeline has
  // run through without a reset
  always_ff @(posedge clk) begin
    running_q <= {running_q[STAGES-2:0], rst_n};
  end

  a_output_latency :
  assert property (@(posedge clk) rst_n && (&running_q) |-> out_valid == $past(in_valid, STAGES));

  // ---------------------------------------------------------------------------
  // Bank swap and ownership
  // ---------------------------------------------------------------------------
  // A commit copies exactly one bank whole, the preset for a preset load and
  // the shadow otherwise, as both stood in the cycle of the decision.
  a_commit_one_bank :
  assert property (@(posedge clk) lane_up |=> commit_done ?
      (active == ((commit_src == COMMIT_SEQ_PRESET) ? $past(
      preset_loaded
  ) : $past(
      shadow
  ))) : (active == $past(
      active
  )));

  a_preset_leaves_nothing :
  assert property (@(posedge clk) lane_up && $past(
      lane_up && seq_preset
  ) && !(seq_preset || seq_shadow || host_commit || adapt_commit) |=> !commit_done);

  a_owner_change_accepted :
  assert property (@(posedge clk) presetn |=> (owner == $past(
      owner
  )) || $past(
      host_owner_wr && !pending
  ));

  a_host_commit_under_host :
  assert property (@(posedge clk) presetn |=> !(commit_done && commit_src == COMMIT_HOST) || $past(
      owner_host
  ));

  a_adapt_commit_allowed :
  assert property (@(posedge clk) presetn |=> !(commit_done && commit_src == COMMIT_ADAPT) || $past(
      adapt_allowed && rst_n
  ));

  a_shadow_owner_writes :
  assert property (@(posedge clk) presetn |=> (shadow == $past(
      shadow
  )) || $past(
      owner_host ? host_wr_shadow : (lane_up && adapt_wr && adapt_enable)
  ));

  // Cover points
  // ---------------------------------------------------------------------------

  c_ffe_commit_preset :
  cover property (@(posedge clk) lane_up && in_valid && commit_done && commit_src == COMMIT_SEQ_PRESET);

  c_ffe_commit_seq :
  cover property (@(posedge clk) lane_up && in_valid && commit_done && commit_src == COMMIT_SEQ_SHADOW);

  c_ffe_commit_host :
  cover property (@(posedge clk) lane_up && in_valid && commit_done && commit_src == COMMIT_HOST);

  c_ffe_commit_adapt :
  cover property (@(posedge clk) lane_up && in_valid && commit_done && commit_src == COMMIT_ADAPT);

  c_ffe_commit_meets_relock :
  cover property (@(posedge clk) lane_up && seq_preset && (host_commit || adapt_commit || pending));

  c_ffe_publish :
  cover property (@(posedge clk) lane_up && host_publish);

  c_ffe_host_commit_in_hold :
  cover property (@(posedge clk) lane_up && host_commit && owner_host && seq_hold);

  for (genvar i = 0; i < PRESETS; i++) begin : g_preset_cover
    c_ffe_publish_index :
    cover property (@(posedge clk) lane_up && host_publish && (publish_index == i));

    c_ffe_load_index :
    cover property (@(posedge clk) lane_up && seq_preset && (seq_index == i));
  end

endmodule
