// =============================================================================
// dm_tical_engine.sv : calibration period, sign updates and common mode
// =============================================================================

module dm_tical_engine
  import dm_pkg::*;
  import dm_tical_pkg::*;
(
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           los,
           dm_tical_csr_if.tical                                           csr,
    output logic                                                           accumulate,
    output logic                                                           first,
    output logic                                                           rotate,
    output logic                 [  TICAL_LEVEL_W-1:0]                     level,
    input  logic signed          [    TICAL_ACC_W-1:0]                     head_error,
    input  logic                 [TICAL_MAG_ACC_W-1:0]                     head_magnitude,
    input  logic signed          [    TICAL_ACC_W-1:0]                     head_skew,
    input  logic                 [         SLICES-1:0][ TICAL_COUNT_W-1:0] hits,
    output logic signed          [         SLICES-1:0][TICAL_OFFSET_W-1:0] offset_state,
    output logic                 [         SLICES-1:0][  TICAL_GAIN_W-1:0] gain_state,
    output logic signed          [         SLICES-1:0][  TICAL_TRIM_W-1:0] trim_state
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int PROCESS_W = $clog2(TICAL_PROCESS);
  localparam int INDEX_W = $clog2(SLICES + 1);
  localparam int SLICE_SUM_W = TICAL_MAG_ACC_W + SLICE_W;
  localparam int SKEW_SUM_W = TICAL_ACC_W + SLICE_W;
  localparam int GAIN_PRODUCT_W = TICAL_MAG_ACC_W + INDEX_W;
  localparam int SKEW_PRODUCT_W = TICAL_ACC_W + INDEX_W + 1;
  localparam int GAIN_ERROR_W = GAIN_PRODUCT_W + 2;
  localparam int SKEW_ERROR_W = SKEW_PRODUCT_W + 1;
  localparam int SCALED_W = (1 << TICAL_STEP_W) + 2;
  localparam int GAIN_TERM_W = TICAL_GAIN_W + 2;
  localparam int GAIN_TOTAL_W = GAIN_TERM_W + SLICE_W;
  localparam int TRIM_TERM_W = TICAL_TRIM_W + 2;
  localparam int TRIM_TOTAL_W = TRIM_TERM_W + SLICE_W;
  localparam int GAIN_MEAN_W = GAIN_TOTAL_W + TICAL_RECIP_W + 1;
  localparam int TRIM_MEAN_W = TRIM_TOTAL_W + TICAL_RECIP_W + 1;
  localparam int GAIN_NEXT_W = GAIN_MEAN_W - TICAL_RECIP_SHIFT + 2;
  localparam int TRIM_NEXT_W = TRIM_MEAN_W - TICAL_RECIP_SHIFT + 2;
  localparam int OFFSET_NEXT_W = TICAL_OFFSET_W + 2;

  localparam int PASS_SUM_FIRST = 1;
  localparam int PASS_STEP_FIRST = PASS_SUM_FIRST + SLICES;
  localparam int PASS_STEP_LAST = PASS_STEP_FIRST + SLICES - 1;
  localparam int COMMIT_AT = TICAL_PROCESS - 1;

  localparam int GAIN_BASE = GAIN_UNITY << TICAL_FRAC;
  localparam int OFFSET_MAX = ((1 << (OFFSET_W - 1)) - 1) << TICAL_FRAC;
  localparam int OFFSET_MIN = -((1 << (OFFSET_W - 1)) << TICAL_FRAC);
  localparam int GAIN_MAX = ((1 << GAIN_W) - 1) << TICAL_FRAC;
  localparam int TRIM_MAX = ((1 << (TRIM_W - 1)) - 1) << TICAL_FRAC;
  localparam int TRIM_MIN = -((1 << (TRIM_W - 1)) << TICAL_FRAC);
  localparam int LEVEL_MAX = (1 << TICAL_LEVEL_W) - 1;
  localparam int LEVEL_SHIFT = SLICE_W + 1;  // the mean of |x| over all slices is 2L

  if (COMMIT_AT < PASS_STEP_LAST + 7) begin : g_process_check
    $error("the processing period is too short for the update pipeline");
  end

  typedef logic [SLICES:0][TICAL_RECIP_W-1:0] recip_table_t;

  function automatic recip_table_t recip_table();
    recip_table_t result;
    result[0] = '0;
    for (int n = 1; n <= SLICES; n++) begin
      result[n] = TICAL_RECIP_W'(((2 << TICAL_RECIP_SHIFT) / n + 1) / 2);
    end
    return result;
  endfunction

  localparam recip_table_t RECIP = recip_table();

  // Step of +1, 0 or -1 times 2**shift
  function automatic logic signed [SCALED_W-1:0] scaled(input logic [1:0] step,
                                                        input logic [TICAL_STEP_W-1:0] shift);
    logic signed [SCALED_W-1:0] unit;
    unit = SCALED_W'(1) <<< shift;
    case (step)
      2'b01:   return unit;
      2'b11:   return -unit;
      default: return '0;
    endcase
  endfunction

  // Minus the sign, as a two-bit step
  function automatic logic [1:0] against(input logic negative, input logic zero);
    if (zero) begin
      return 2'b00;
    end
    return negative ? 2'b01 : 2'b11;
  endfunction

  // ---------------------------------------------------------------------------
  // Period counter
  // ---------------------------------------------------------------------------
  logic                     processing_q;
  logic [TICAL_WIN_MAX-1:0] count_q;
  logic [    PROCESS_W-1:0] step_q;
  logic [  TICAL_WIN_W-1:0] length_q;
  logic [TICAL_WIN_MAX-1:0] count_last;
  logic [  TICAL_WIN_W-1:0] length_taken;
  logic                     commit;

  assign count_last = TICAL_WIN_MAX'((1 << length_q) - 1);
  assign length_taken = (csr.cfg.win_log2 < TICAL_WIN_W'(TICAL_WIN_MIN)) ?
      TICAL_WIN_W'(TICAL_WIN_MIN) : csr.cfg.win_log2;
  assign commit = processing_q && (step_q == PROCESS_W'(COMMIT_AT));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      processing_q <= 1'b0;
      count_q      <= '0;
      step_q       <= '0;
      length_q     <= TICAL_WIN_W'(TICAL_WIN_MIN);
    end else if (!processing_q) begin
      if (count_q == '0) begin
        length_q <= length_taken;
      end
      if (count_q == count_last) begin
        processing_q <= 1'b1;
        count_q      <= '0;
        step_q       <= '0;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end else if (commit) begin
      processing_q <= 1'b0;
    end else begin
      step_q <= step_q + 1'b1;
    end
  end

  assign accumulate = rst_n && !processing_q;
  assign first = accumulate && (count_q == '0);
  assign rotate = processing_q && (step_q >= PROCESS_W'(PASS_SUM_FIRST)) &&
      (step_q <= PROCESS_W'(PASS_STEP_LAST));

  // ---------------------------------------------------------------------------
  // Loss of signal in the accumulation
  // ---------------------------------------------------------------------------
  logic los_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      los_seen_q <= 1'b0;
    end else if (accumulate) begin
      los_seen_q <= first ? los : (los_seen_q || los);
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot at the first processing cycle
  // ---------------------------------------------------------------------------
  logic                    snapshot;
  logic                    update_q;
  logic                    offset_en_q;
  logic                    gain_en_q;
  logic                    skew_en_q;
  logic [TICAL_STEP_W-1:0] offset_shift_q;
  logic [TICAL_STEP_W-1:0] gain_shift_q;
  logic [TICAL_STEP_W-1:0] trim_shift_q;
  logic [      SLICES-1:0] manual_q;
  logic [      SLICES-1:0] saturated_q;

  assign snapshot = processing_q && (step_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_q       <= 1'b0;
      offset_en_q    <= 1'b0;
      gain_en_q      <= 1'b0;
      skew_en_q      <= 1'b0;
      offset_shift_q <= '0;
      gain_shift_q   <= '0;
      trim_shift_q   <= '0;
      manual_q       <= '0;
      saturated_q    <= '0;
    end else if (snapshot) begin
      update_q       <= csr.cfg.enable && !csr.cfg.freeze && !los_seen_q;
      offset_en_q    <= csr.cfg.offset_en;
      gain_en_q      <= csr.cfg.gain_en;
      skew_en_q      <= csr.cfg.skew_en;
      offset_shift_q <= csr.cfg.offset_step;
      gain_shift_q   <= csr.cfg.gain_step;
      trim_shift_q   <= csr.cfg.trim_step;
      manual_q       <= csr.manual;
      for (int s = 0; s < SLICES; s++) begin
        saturated_q[s] <= hits[s] > csr.cfg.sat_count;
      end
    end
  end

  // Slices that update
  logic [SLICES-1:0] held;
  logic [SLICES-1:0] near;
  logic [SLICES-1:0] offset_mask;
  logic [SLICES-1:0] gain_mask;
  logic [SLICES-1:0] skew_mask;

  assign held = saturated_q | manual_q;
  assign near = {saturated_q[0], saturated_q[SLICES-1:1]} |
      {saturated_q[SLICES-2:0], saturated_q[SLICES-1]};
  assign offset_mask = offset_en_q ? ~held : '0;
  assign gain_mask = gain_en_q ? ~held : '0;
  assign skew_mask = skew_en_q ? ~(held | near) : '0;

  // ---------------------------------------------------------------------------
  // First pass: sums and counts over the updating slices
  // ---------------------------------------------------------------------------
  logic                          sum_pass;
  logic        [    SLICE_W-1:0] head_slice;
  logic        [SLICE_SUM_W-1:0] magnitude_sum_q;
  logic        [SLICE_SUM_W-1:0] all_sum_q;
  logic signed [ SKEW_SUM_W-1:0] skew_sum_q;
  logic        [    INDEX_W-1:0] gain_count_q;
  logic        [    INDEX_W-1:0] skew_count_q;
  logic                          restart;

  assign sum_pass = processing_q && (step_q >= PROCESS_W'(PASS_SUM_FIRST)) &&
      (step_q < PROCESS_W'(PASS_STEP_FIRST));
  assign head_slice = SLICE_W'(step_q - PROCESS_W'(PASS_SUM_FIRST));
  assign restart = (head_slice == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      all_sum_q       <= '0;
      magnitude_sum_q <= '0;
      skew_sum_q      <= '0;
      gain_count_q    <= '0;
      skew_count_q    <= '0;
    end else if (sum_pass) begin
      all_sum_q <= (restart ? '0 : all_sum_q) + SLICE_SUM_W'(head_magnitude);
      magnitude_sum_q <= (restart ? '0 : magnitude_sum_q) +
          (gain_mask[head_slice] ? SLICE_SUM_W'(head_magnitude) : '0);
      skew_sum_q <= (restart ? '0 : skew_sum_q) +
          (skew_mask[head_slice] ? SKEW_SUM_W'(head_skew) : '0);
      gain_count_q <= (restart ? '0 : gain_count_q) + INDEX_W'(gain_mask[head_slice]);
      skew_count_q <= (restart ? '0 : skew_count_q) + INDEX_W'(skew_mask[head_slice]);
    end
  end

  // ---------------------------------------------------------------------------
  // Second pass: steps
  // ---------------------------------------------------------------------------
  // Read, multiply by the slice count, compare with the sum, then add the
  // stepped state to the common-mode sums, one stage each.
  logic                              read_valid_q;
  logic        [        SLICE_W-1:0] read_slice_q;
  logic        [TICAL_MAG_ACC_W-1:0] read_magnitude_q;
  logic signed [    TICAL_ACC_W-1:0] read_skew_q;
  logic        [                1:0] read_offset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= processing_q && (step_q >= PROCESS_W'(PASS_STEP_FIRST)) &&
          (step_q <= PROCESS_W'(PASS_STEP_LAST));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_slice_q     <= '0;
      read_magnitude_q <= '0;
      read_skew_q      <= '0;
      read_offset_q    <= '0;
    end else begin
      read_slice_q     <= head_slice;
      read_magnitude_q <= head_magnitude;
      read_skew_q      <= head_skew;
      read_offset_q    <= against(head_error[TICAL_ACC_W-1], head_error == '0);
    end
  end

  logic                             product_valid_q;
  logic        [       SLICE_W-1:0] product_slice_q;
  logic        [GAIN_PRODUCT_W-1:0] gain_product_q;
  logic signed [SKEW_PRODUCT_W-1:0] skew_product_q;
  logic        [               1:0] product_offset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_slice_q  <= '0;
      gain_product_q   <= '0;
      skew_product_q   <= '0;
      product_offset_q <= '0;
    end else begin
      product_slice_q <= read_slice_q;
      gain_product_q <= GAIN_PRODUCT_W'(read_magnitude_q) * GAIN_PRODUCT_W'(gain_count_q);
      skew_product_q <= SKEW_PRODUCT_W'(read_skew_q) * SKEW_PRODUCT_W'(signed'({1'b0, skew_count_q}));
      product_offset_q <= read_offset_q;
    end
  end

  logic signed [GAIN_ERROR_W-1:0] gain_error;
  logic signed [SKEW_ERROR_W-1:0] skew_error;
  logic        [             1:0] gain_step;
  logic        [             1:0] trim_step;

  assign gain_error = GAIN_ERROR_W'(gain_product_q) - GAIN_ERROR_W'(magnitude_sum_q);
  assign skew_error = SKEW_ERROR_W'(skew_product_q) - SKEW_ERROR_W'(skew_sum_q);
  assign gain_step = gain_mask[product_slice_q] ? against(
      gain_error[GAIN_ERROR_W-1], gain_error == '0
  ) : 2'b00;
  assign trim_step = skew_mask[product_slice_q] ? against(
      skew_error[SKEW_ERROR_W-1], skew_error == '0
  ) : 2'b00;

  logic [ SLICES-1:0][1:0] offset_steps_q;
  logic [ SLICES-1:0][1:0] gain_steps_q;
  logic [ SLICES-1:0][1:0] trim_steps_q;
  logic                    step_valid_q;
  logic [SLICE_W-1:0]      step_slice_q;
  logic [        1:0]      gain_step_q;
  logic [        1:0]      trim_step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_steps_q <= '0;
      gain_steps_q   <= '0;
      trim_steps_q   <= '0;
    end else if (product_valid_q) begin
      offset_steps_q[product_slice_q] <= offset_mask[product_slice_q] ? product_offset_q : 2'b00;
      gain_steps_q[product_slice_q]   <= gain_step;
      trim_steps_q[product_slice_q]   <= trim_step;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
    end else begin
      step_valid_q <= product_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_slice_q <= '0;
      gain_step_q  <= '0;
      trim_step_q  <= '0;
    end else begin
      step_slice_q <= product_slice_q;
      gain_step_q  <= gain_step;
      trim_step_q  <= trim_step;
    end
  end

  // Common-mode sums of the stepped state
  logic signed [ GAIN_TERM_W-1:0] gain_term;
  logic signed [ TRIM_TERM_W-1:0] trim_term;
  logic signed [GAIN_TOTAL_W-1:0] gain_total_q;
  logic signed [TRIM_TOTAL_W-1:0] trim_total_q;
  logic                           total_restart;

  assign gain_term = GAIN_TERM_W'(signed'({1'b0, gain_state[step_slice_q]})) + GAIN_TERM_W'(scaled(
      gain_step_q, gain_shift_q
  )) - GAIN_TERM_W'(GAIN_BASE);
  assign trim_term = TRIM_TERM_W'(signed'(trim_state[step_slice_q])) + TRIM_TERM_W'(scaled(
      trim_step_q, trim_shift_q
  ));
  assign total_restart = (step_slice_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_total_q <= '0;
      trim_total_q <= '0;
    end else if (step_valid_q) begin
      gain_total_q <= (total_restart ? '0 : gain_total_q) +
          (gain_mask[step_slice_q] ? GAIN_TOTAL_W'(gain_term) : '0);
      trim_total_q <= (total_restart ? '0 : trim_total_q) +
          (skew_mask[step_slice_q] ? TRIM_TOTAL_W'(trim_term) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Common mode, round(total / n) through a reciprocal table
  // ---------------------------------------------------------------------------
  logic signed [GAIN_MEAN_W-1:0] gain_mean_product_q;
  logic signed [TRIM_MEAN_W-1:0] trim_mean_product_q;
  logic signed [GAIN_MEAN_W-1:0] gain_mean_rounded;
  logic signed [TRIM_MEAN_W-1:0] trim_mean_rounded;
  logic signed [GAIN_NEXT_W-1:0] gain_mean_q;
  logic signed [TRIM_NEXT_W-1:0] trim_mean_q;

  localparam logic signed [GAIN_MEAN_W-1:0] GAIN_HALF = GAIN_MEAN_W'(1) <<< (TICAL_RECIP_SHIFT - 1);
  localparam logic signed [TRIM_MEAN_W-1:0] TRIM_HALF = TRIM_MEAN_W'(1) <<< (TICAL_RECIP_SHIFT - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_mean_product_q <= '0;
      trim_mean_product_q <= '0;
    end else begin
      gain_mean_product_q <= GAIN_MEAN_W'(gain_total_q) *
          GAIN_MEAN_W'(signed'({1'b0, RECIP[gain_count_q]}));
      trim_mean_product_q <= TRIM_MEAN_W'(trim_total_q) *
          TRIM_MEAN_W'(signed'({1'b0, RECIP[skew_count_q]}));
    end
  end

  assign gain_mean_rounded = (gain_mean_product_q + GAIN_HALF) >>> TICAL_RECIP_SHIFT;
  assign trim_mean_rounded = (trim_mean_product_q + TRIM_HALF) >>> TICAL_RECIP_SHIFT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_mean_q <= '0;
      trim_mean_q <= '0;
    end else begin
      gain_mean_q <= gain_mean_rounded[GAIN_NEXT_W-1:0];
      trim_mean_q <= trim_mean_rounded[TRIM_NEXT_W-1:0];
    end
  end

  logic unused_mean;
  assign unused_mean = ^{
    gain_mean_rounded[GAIN_MEAN_W-1:GAIN_NEXT_W], trim_mean_rounded[TRIM_MEAN_W-1:TRIM_NEXT_W]
  };

  // ---------------------------------------------------------------------------
  // Correction state
  // ---------------------------------------------------------------------------
  // Register values load in every cycle outside processing and in the commit
  // cycle, so a host change waits at most one processing run and never meets
  // a state the engine is reading.
  logic load_window;

  assign load_window = !processing_q || commit;

  for (genvar s = 0; s < SLICES; s++) begin : g_state
    logic                            load;
    logic signed [OFFSET_NEXT_W-1:0] offset_next;
    logic signed [  GAIN_NEXT_W-1:0] gain_next;
    logic signed [  TRIM_NEXT_W-1:0] trim_next;

    assign load = load_window && (!csr.cfg.enable || csr.manual[s]);

    assign offset_next = OFFSET_NEXT_W'(signed'(offset_state[s])) + OFFSET_NEXT_W'(scaled(
        offset_steps_q[s], offset_shift_q
    ));
    assign gain_next = GAIN_NEXT_W'(signed'({1'b0, gain_state[s]})) + GAIN_NEXT_W'(scaled(
        gain_steps_q[s], gain_shift_q
    )) - gain_mean_q;
    assign trim_next = TRIM_NEXT_W'(signed'(trim_state[s])) + TRIM_NEXT_W'(scaled(
        trim_steps_q[s], trim_shift_q
    )) - trim_mean_q;

    // The reset loads constants, not CAL_SLICE. A load of constant bits
    // through the register mux left an unknown start value unknown in the
    // gate-level reset check.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        offset_state[s] <= '0;
        gain_state[s]   <= TICAL_GAIN_W'(GAIN_BASE);
        trim_state[s]   <= '0;
      end else if (load) begin
        offset_state[s] <= TICAL_OFFSET_W'(signed'(csr.offset[s])) <<< TICAL_FRAC;
        gain_state[s]   <= TICAL_GAIN_W'(csr.gain[s]) << TICAL_FRAC;
        trim_state[s]   <= TICAL_TRIM_W'(signed'(csr.trim[s])) <<< TICAL_FRAC;
      end else if (commit && update_q) begin
        if (offset_mask[s]) begin
          if (offset_next > OFFSET_NEXT_W'(OFFSET_MAX)) begin
            offset_state[s] <= TICAL_OFFSET_W'(OFFSET_MAX);
          end else if (offset_next < OFFSET_NEXT_W'(OFFSET_MIN)) begin
            offset_state[s] <= TICAL_OFFSET_W'(OFFSET_MIN);
          end else begin
            offset_state[s] <= TICAL_OFFSET_W'(offset_next);
          end
        end
        if (gain_mask[s]) begin
          if (gain_next > GAIN_NEXT_W'(GAIN_MAX)) begin
            gain_state[s] <= TICAL_GAIN_W'(GAIN_MAX);
          end else if (gain_next < 0) begin
            gain_state[s] <= '0;
          end else begin
            gain_state[s] <= TICAL_GAIN_W'(gain_next);
          end
        end
        if (skew_mask[s]) begin
          if (trim_next > TRIM_NEXT_W'(TRIM_MAX)) begin
            trim_state[s] <= TICAL_TRIM_W'(TRIM_MAX);
          end else if (trim_next < TRIM_NEXT_W'(TRIM_MIN)) begin
            trim_state[s] <= TICAL_TRIM_W'(TRIM_MIN);
          end else begin
            trim_state[s] <= TICAL_TRIM_W'(trim_next);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status and decision level
  // ---------------------------------------------------------------------------
  logic [SLICE_SUM_W-1:0] level_sum;
  logic [  TICAL_WIN_W:0] level_shift;

  assign level_shift = (TICAL_WIN_W + 1)'(length_q) + (TICAL_WIN_W + 1)'(LEVEL_SHIFT);
  assign level_sum   = all_sum_q >> level_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.saturated <= '0;
      csr.updates   <= '0;
      level         <= '0;
    end else if (commit) begin
      csr.saturated <= saturated_q;
      if (update_q && (csr.updates != '1)) begin
        csr.updates <= csr.updates + 1'b1;
      end
      level <= (level_sum > SLICE_SUM_W'(LEVEL_MAX)) ? TICAL_LEVEL_W'(LEVEL_MAX) :
          TICAL_LEVEL_W'(level_sum);
    end
  end

  assign csr.level = level;

endmodule
