// =============================================================================
// dm_tical_checker.sv : calibration state, load and status assertions
// =============================================================================

module dm_tical_checker
  import dm_pkg::*;
  import dm_tical_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   enable,
    input logic [ SLICES-1:0]                     manual,
    input logic [ SLICES-1:0][      OFFSET_W-1:0] host_offset,
    input logic [ SLICES-1:0][        GAIN_W-1:0] host_gain,
    input logic [ SLICES-1:0][        TRIM_W-1:0] host_trim,
    input logic                                   processing,
    input logic                                   commit,
    input logic [ SLICES-1:0][TICAL_OFFSET_W-1:0] offset_state,
    input logic [ SLICES-1:0][  TICAL_GAIN_W-1:0] gain_state,
    input logic [ SLICES-1:0][  TICAL_TRIM_W-1:0] trim_state,
    input logic [ SLICES-1:0][      OFFSET_W-1:0] cal_offset,
    input logic [ SLICES-1:0][        GAIN_W-1:0] cal_gain,
    input logic [ SLICES-1:0][        TRIM_W-1:0] cal_trim,
    input logic [ SLICES-1:0]                     saturated,
    input logic [COUNT_W-1:0]                     updates
);

  localparam int OFFSET_MAX = ((1 << (OFFSET_W - 1)) - 1) << TICAL_FRAC;
  localparam int GAIN_MAX = ((1 << GAIN_W) - 1) << TICAL_FRAC;
  localparam int TRIM_MAX = ((1 << (TRIM_W - 1)) - 1) << TICAL_FRAC;
  localparam int GAIN_BASE = GAIN_UNITY << TICAL_FRAC;

  logic load_window;

  assign load_window = !processing || commit;

  // ---------------------------------------------------------------------------
  // State moves only at loads and commits
  // ---------------------------------------------------------------------------
  a_state_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      load_window
  ) |-> $stable(
      {offset_state, gain_state, trim_state}
  ))
  else $error("calibration state changed inside processing");

  a_status_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      commit
  ) |-> $stable(
      saturated
  ))
  else $error("saturation status changed outside a commit");

  a_updates_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (updates == $past(
      updates
  )) || (updates == $past(
      updates
  ) + 1'b1))
  else $error("update counter moved by more than one");

  // ---------------------------------------------------------------------------
  // Range of the state
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    a_gain_range :
    assert property (@(posedge clk) disable iff (!rst_n) gain_state[s] <= TICAL_GAIN_W'(GAIN_MAX))
    else $error("gain state of slice %0d above its limit", s);

    a_trim_range :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(
        trim_state[s]
    ) <= $signed(
        TICAL_TRIM_W'(TRIM_MAX)
    ))
    else $error("trim state of slice %0d above its limit", s);

    a_offset_range :
    assert property (@(posedge clk) disable iff (!rst_n) $signed(
        offset_state[s]
    ) <= $signed(
        TICAL_OFFSET_W'(OFFSET_MAX)
    ))
    else $error("offset state of slice %0d above its limit", s);

    // Register values reach the port one cycle after a load
    a_load :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n && load_window && (!enable || manual[s])
    ) |-> (cal_offset[s] == $past(
        host_offset[s]
    )) && (cal_gain[s] == $past(
        host_gain[s]
    )) && (cal_trim[s] == $past(
        host_trim[s]
    )))
    else $error("slice %0d does not carry its register values after a load", s);

    // Constants, not the registers, after rst_n
    a_reset :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        rst_n
    ) |-> (offset_state[s] == '0) && (gain_state[s] == TICAL_GAIN_W'(GAIN_BASE)) &&
        (trim_state[s] == '0))
    else $error("slice %0d not at offset 0, gain 512 and trim 0 after rst_n", s);
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  c_tical_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) enable && saturated != '0);

endmodule
