// =============================================================================
// dm_slicer_core.sv : PAM4 decisions and reliability flags
// =============================================================================

module dm_slicer_core
  import dm_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  slicer_cfg_t                        cfg,
    input  logic        [SCALE_W-1:0]           target_scale,
    input  logic                               in_valid,
    input  logic        [LANES-1:0][  Y_W-1:0] in_y,
    output logic                               out_valid,
    output logic        [LANES-1:0][  Y_W-1:0] out_y,
    output logic        [LANES-1:0][SYM_W-1:0] out_sym,
    output logic        [LANES-1:0]            out_rel
);

  // ---------------------------------------------------------------------------
  // Widths and delays
  // ---------------------------------------------------------------------------
  localparam int CFG_DELAY = INGRESS_LATENCY + FFE_LATENCY + 1;
  localparam int RAW_STAGES = CFG_DELAY - 2;
  localparam int BOUND_W = Y_W + 1;
  localparam int WIDE_W = Y_W + 2;

  localparam logic signed [WIDE_W-1:0] Y_MAX = WIDE_W'((1 << (Y_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] Y_MIN = -WIDE_W'(1 << (Y_W - 1));

  typedef logic signed [Y_W-1:0] y_t;
  typedef logic signed [BOUND_W-1:0] bound_t;

  function automatic y_t saturate(input logic signed [WIDE_W-1:0] value);
    if (value > Y_MAX) begin
      return y_t'(Y_MAX);
    end
    if (value < Y_MIN) begin
      return y_t'(Y_MIN);
    end
    return y_t'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Settings pipeline
  // ---------------------------------------------------------------------------
  // The active settings travel beside the data so that a change lands on a
  // vector boundary. Every stage loads the current value during rst_n, so the
  // first vector after reset sees settled settings. With FOLLOW set the
  // adapted L enters in place of SCALE and travels the same way.
  slicer_cfg_t cfg_entry;
  slicer_cfg_t [RAW_STAGES-1:0] cfg_pipe;

  always_comb begin
    cfg_entry = cfg;
    if (cfg.follow) begin
      cfg_entry.scale = target_scale;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < RAW_STAGES; s++) begin
        cfg_pipe[s] <= cfg_entry;
      end
    end else begin
      cfg_pipe[0] <= cfg_entry;
      for (int s = 1; s < RAW_STAGES; s++) begin
        cfg_pipe[s] <= cfg_pipe[s-1];
      end
    end
  end

  slicer_cfg_t cfg_late;
  logic        unused_follow;
  assign cfg_late      = cfg_pipe[RAW_STAGES-1];
  assign unused_follow = cfg_late.follow;

  // ---------------------------------------------------------------------------
  // Thresholds
  // ---------------------------------------------------------------------------
  logic signed [WIDE_W-1:0] twice_scale;
  y_t                       derived_lo;
  y_t                       derived_hi;

  assign twice_scale = WIDE_W'({cfg_late.scale, 1'b0});
  assign derived_lo  = saturate(-twice_scale);
  assign derived_hi  = saturate(twice_scale);

  y_t                  thr_lo;
  y_t                  thr_mid;
  y_t                  thr_hi;
  logic [MARGIN_W-1:0] margin;

  // No reset needed here, since these stages refill from the flushed pipeline
  // before the first valid vector reaches the comparators.
  always_ff @(posedge clk) begin
    if (!cfg_late.derived) begin
      thr_lo  <= cfg_late.thr_lo;
      thr_mid <= cfg_late.thr_mid;
      thr_hi  <= cfg_late.thr_hi;
    end else begin
      thr_lo  <= derived_lo;
      thr_mid <= '0;
      thr_hi  <= derived_hi;
    end
    margin <= cfg_late.margin;
  end

  // Reliability bounds, one pair per threshold
  bound_t thr_lo_q;
  bound_t thr_mid_q;
  bound_t thr_hi_q;
  bound_t lo_above;
  bound_t lo_below;
  bound_t mid_above;
  bound_t mid_below;
  bound_t hi_above;
  bound_t hi_below;

  always_ff @(posedge clk) begin
    thr_lo_q  <= BOUND_W'(thr_lo);
    thr_mid_q <= BOUND_W'(thr_mid);
    thr_hi_q  <= BOUND_W'(thr_hi);
    lo_above  <= BOUND_W'(thr_lo) + bound_t'({1'b0, margin});
    lo_below  <= BOUND_W'(thr_lo) - bound_t'({1'b0, margin});
    mid_above <= BOUND_W'(thr_mid) + bound_t'({1'b0, margin});
    mid_below <= BOUND_W'(thr_mid) - bound_t'({1'b0, margin});
    hi_above  <= BOUND_W'(thr_hi) + bound_t'({1'b0, margin});
    hi_below  <= BOUND_W'(thr_hi) - bound_t'({1'b0, margin});
  end

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][SYM_W-1:0] sym;
  logic [LANES-1:0]            rel;

  for (genvar p = 0; p < LANES; p++) begin : g_position
    bound_t y;
    assign y = BOUND_W'(y_t'(in_y[p]));

    always_comb begin
      if (y >= thr_hi_q) begin
        sym[p] = SYM_P3;
      end else if (y >= thr_mid_q) begin
        sym[p] = SYM_P1;
      end else if (y >= thr_lo_q) begin
        sym[p] = SYM_M1;
      end else begin
        sym[p] = SYM_M3;
      end
    end

    assign rel[p] = (y >= lo_above || y <= lo_below) &&
                    (y >= mid_above || y <= mid_below) &&
                    (y >= hi_above || y <= hi_below);
  end

  // ---------------------------------------------------------------------------
  // Early tap register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_y     <= '0;
      out_sym   <= '0;
      out_rel   <= '0;
    end else begin
      out_valid <= in_valid;
      out_y     <= in_y;
      out_sym   <= sym;
      out_rel   <= rel;
    end
  end

endmodule
