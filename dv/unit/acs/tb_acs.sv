// =============================================================================
// tb_acs.sv : ACS step against an integer reference
// =============================================================================

module tb_acs;

  import dm_pkg::*;

  localparam int LOW_MARGIN_W = MLSE_BM_W;
  localparam int VECTORS = 200_000;
  localparam int CHAIN_LENGTH = 64;
  localparam longint PM_MOD = 64'd1 << MLSE_PM_W;
  localparam int BM_MAX = (1 << MLSE_BM_W) - 1;
  localparam int MARGIN_MAX = (1 << LOW_MARGIN_W) - 1;
  localparam int SPREAD_MAX = BM_MAX;

  typedef longint metric_t[MLSE_STATES];
  typedef int branch_t[MLSE_STATES][MLSE_STATES];

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic [ MLSE_STATES-1:0][  MLSE_PM_W-1:0]                pm_in;
  logic [ MLSE_STATES-1:0][MLSE_STATES-1:0][MLSE_BM_W-1:0] bm;
  logic [LOW_MARGIN_W-1:0]                                 margin;
  logic [ MLSE_STATES-1:0][  MLSE_PM_W-1:0]                pm_out;
  logic [ MLSE_STATES-1:0][      SYM_W-1:0]                decision;
  logic [ MLSE_STATES-1:0]                                 low_margin;

  dm_mlse_acs #(
      .LOW_MARGIN_W(LOW_MARGIN_W)
  ) dut (
      .pm_in     (pm_in),
      .bm        (bm),
      .margin    (margin),
      .pm_out    (pm_out),
      .decision  (decision),
      .low_margin(low_margin)
  );

  // ---------------------------------------------------------------------------
  // Reference on unwrapped integer metrics
  // ---------------------------------------------------------------------------
  metric_t ref_metric;
  int      ref_decision[MLSE_STATES];
  bit      ref_low     [MLSE_STATES];
  longint  ref_gap     [MLSE_STATES];

  function automatic void reference(input metric_t metric, input branch_t branch,
                                    input int threshold);
    for (int ns = 0; ns < MLSE_STATES; ns++) begin
      longint cand       [MLSE_STATES];
      longint best;
      longint second;
      int     best_state;

      for (int os = 0; os < MLSE_STATES; os++) cand[os] = metric[os] + longint'(branch[ns][os]);

      best_state = 0;
      for (int os = 1; os < MLSE_STATES; os++) begin
        if (cand[os] < cand[best_state]) best_state = os;
      end
      best   = cand[best_state];

      second = -1;
      for (int os = 0; os < MLSE_STATES; os++) begin
        if (os != best_state && (second < 0 || cand[os] < second)) second = cand[os];
      end

      ref_metric[ns]   = best;
      ref_decision[ns] = best_state;
      ref_gap[ns]      = second - best;
      ref_low[ns]      = (second - best) < longint'(threshold);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  function automatic int pick(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic metric_t random_metrics(input int spread);
    metric_t metric;
    longint  base;
    base = {$urandom, $urandom} & 64'h0000_00ff_ffff_ffff;
    for (int s = 0; s < MLSE_STATES; s++) metric[s] = base + longint'(pick(0, spread));
    return metric;
  endfunction

  function automatic int random_spread();
    case ($urandom_range(
        3
    ))
      0:       return 0;
      1:       return pick(0, 15);
      2:       return SPREAD_MAX;
      default: return pick(0, SPREAD_MAX);
    endcase
  endfunction

  function automatic branch_t random_branches();
    branch_t branch;
    int      mode;
    mode = int'($urandom_range(3));
    for (int ns = 0; ns < MLSE_STATES; ns++) begin
      for (int os = 0; os < MLSE_STATES; os++) begin
        case (mode)
          0:       branch[ns][os] = pick(0, BM_MAX);
          1:       branch[ns][os] = $urandom_range(1) == 1 ? BM_MAX : 0;
          2:       branch[ns][os] = pick(0, 7);
          default: branch[ns][os] = pick(BM_MAX - 7, BM_MAX);
        endcase
      end
    end
    return branch;
  endfunction

  // Branches that make every candidate of a new state equal
  function automatic branch_t tie_branches(input metric_t metric, input int partial);
    branch_t branch;
    longint  low;
    longint  high;
    low  = metric[0];
    high = metric[0];
    for (int s = 1; s < MLSE_STATES; s++) begin
      if (metric[s] < low) low = metric[s];
      if (metric[s] > high) high = metric[s];
    end
    for (int ns = 0; ns < MLSE_STATES; ns++) begin
      longint target;
      target = high + longint'(pick(0, BM_MAX - int'(high - low)));
      for (int os = 0; os < MLSE_STATES; os++) begin
        branch[ns][os] = int'(target - metric[os]);
        if (partial != 0 && $urandom_range(1) == 1) branch[ns][os] = pick(0, BM_MAX);
      end
    end
    return branch;
  endfunction

  function automatic int random_margin();
    case ($urandom_range(
        3
    ))
      0:       return 0;
      1:       return MARGIN_MAX;
      default: return pick(0, MARGIN_MAX);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Apply and check
  // ---------------------------------------------------------------------------
  int checked;
  int low_seen;
  int tie_seen;
  int wrap_seen;

  // Wrapped order differs from the unwrapped order
  function automatic bit crosses_wrap(input metric_t metric);
    for (int s = 0; s < MLSE_STATES; s++) begin
      for (int t = 0; t < MLSE_STATES; t++) begin
        if (metric[s] < metric[t] && metric[s] % PM_MOD > metric[t] % PM_MOD) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic apply_and_check(input metric_t metric, input branch_t branch, input int threshold);
    for (int s = 0; s < MLSE_STATES; s++) begin
      pm_in[s] = MLSE_PM_W'(metric[s] % PM_MOD);
      for (int os = 0; os < MLSE_STATES; os++) bm[s][os] = MLSE_BM_W'(branch[s][os]);
    end
    margin = LOW_MARGIN_W'(threshold);
    #1;

    reference(metric, branch, threshold);
    for (int ns = 0; ns < MLSE_STATES; ns++) begin
      if (pm_out[ns] !== MLSE_PM_W'(ref_metric[ns] % PM_MOD) ||
          decision[ns] !== SYM_W'(ref_decision[ns]) || low_margin[ns] !== ref_low[ns]) begin
        $display("mismatch at vector %0d, new state %0d", checked, ns);
        for (int os = 0; os < MLSE_STATES; os++) begin
          $display("  old %0d: pm %0d (unwrapped %0d) bm %0d", os, pm_in[os], metric[os],
                   branch[ns][os]);
        end
        $display("  margin %0d", threshold);
        $display("  expected pm %0d decision %0d low %0d (gap %0d)", ref_metric[ns] % PM_MOD,
                 ref_decision[ns], ref_low[ns], ref_gap[ns]);
        $display("  seen     pm %0d decision %0d low %0d", pm_out[ns], decision[ns],
                 low_margin[ns]);
        $fatal(1, "ACS mismatch");
      end
      if (ref_low[ns]) low_seen++;
      if (ref_gap[ns] == 0) tie_seen++;
    end
    if (crosses_wrap(metric)) wrap_seen++;
    checked++;
  endtask

  // Margin on the decision boundary of new state 0
  function automatic int boundary_margin(input metric_t metric, input branch_t branch);
    int threshold;
    reference(metric, branch, 0);
    threshold = int'(ref_gap[0]) + pick(-1, 1);
    if (threshold < 0) threshold = 0;
    if (threshold > MARGIN_MAX) threshold = MARGIN_MAX;
    return threshold;
  endfunction

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    metric_t metric;
    branch_t branch;
    int      seed;
    int      threshold;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // All metrics and branches equal, across the wrap point
    for (int step = 0; step < 256; step++) begin
      longint base;
      base = PM_MOD * 3 - 128 + longint'(step);
      for (int s = 0; s < MLSE_STATES; s++) metric[s] = base;
      for (int ns = 0; ns < MLSE_STATES; ns++) begin
        for (int os = 0; os < MLSE_STATES; os++) branch[ns][os] = step % 2 == 0 ? 0 : BM_MAX;
      end
      apply_and_check(metric, branch, step % 3 == 0 ? 0 : (step % 3 == 1 ? 1 : MARGIN_MAX));
    end

    // Widest spread on both sides of the wrap point
    for (int step = 0; step < 4096; step++) begin
      longint base;
      base = PM_MOD * 5 - longint'(SPREAD_MAX) - 64 + longint'(step);
      metric = '{
          base,
          base + longint'(SPREAD_MAX),
          base + longint'(pick(0, SPREAD_MAX)),
          base + longint'(SPREAD_MAX)
      };
      branch = random_branches();
      apply_and_check(metric, branch, random_margin());
    end

    // Independent random vectors
    while (checked < VECTORS / 2) begin
      metric = random_metrics(random_spread());
      case ($urandom_range(
          7
      ))
        0:    branch = tie_branches(metric, 0);
        1:    branch = tie_branches(metric, 1);
        2, 3: branch = random_branches();
        default: begin
          for (int ns = 0; ns < MLSE_STATES; ns++) begin
            for (int os = 0; os < MLSE_STATES; os++) branch[ns][os] = pick(0, BM_MAX);
          end
        end
      endcase
      threshold = $urandom_range(1) == 1 ? boundary_margin(metric, branch) : random_margin();
      apply_and_check(metric, branch, threshold);
    end

    // Chained steps, metrics wrapping freely
    while (checked < VECTORS) begin
      metric = random_metrics(0);
      for (int step = 0; step < CHAIN_LENGTH; step++) begin
        branch    = $urandom_range(7) == 0 ? tie_branches(metric, 1) : random_branches();
        threshold = $urandom_range(1) == 1 ? boundary_margin(metric, branch) : random_margin();
        apply_and_check(metric, branch, threshold);
        metric = ref_metric;
      end
    end

    $display("checked %0d vectors (%0d low-margin, %0d tied, %0d near the wrap point)", checked,
             low_seen, tie_seen, wrap_seen);
    if (low_seen == 0 || tie_seen == 0 || wrap_seen == 0) $fatal(1, "corner cases not reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
