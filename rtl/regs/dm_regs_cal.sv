// =============================================================================
// dm_regs_cal.sv : TI-ADC calibration registers
// =============================================================================

module dm_regs_cal
  import dm_pkg::*;
  import dm_regs_pkg::*;
  import dm_tical_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 presetn,
    input  logic                [  CAL_REGS-1:0]                 write,
    input  logic                [   SLICE_W-1:0]                 index,
    input  logic                [APB_DATA_W-1:0]                 pwdata,
    input  logic                [APB_DATA_W-1:0]                 write_mask,
           dm_tical_csr_if.regs                                  tical_csr,
           dm_cal_if.unit                                        cal,
    output logic                [  CAL_REGS-1:0][APB_DATA_W-1:0] word
);

  // ---------------------------------------------------------------------------
  // Register selects
  // ---------------------------------------------------------------------------
  localparam int CTRL = REG_CAL_CTRL - CAL_FIRST;
  localparam int SAT = REG_CAL_SAT - CAL_FIRST;
  localparam int STATUS = REG_CAL_STATUS - CAL_FIRST;
  localparam int SATURATED = REG_CAL_SATURATED - CAL_FIRST;
  localparam int UPDATES = REG_CAL_UPDATES - CAL_FIRST;
  localparam int SLICE = REG_CAL_SLICE - CAL_FIRST;
  localparam int VALUE = REG_CAL_VALUE - CAL_FIRST;

  tical_cfg_t                                cfg_q;
  logic       [  SLICES-1:0]                 manual_q;
  logic       [  SLICES-1:0][  OFFSET_W-1:0] offset_q;
  logic       [  SLICES-1:0][    GAIN_W-1:0] gain_q;
  logic       [  SLICES-1:0][    TRIM_W-1:0] trim_q;

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------
  logic       [CAL_REGS-1:0][APB_DATA_W-1:0] word_next;

  always_comb begin
    word = '0;

    // Settings
    word[CTRL][CAL_ENABLE] = cfg_q.enable;
    word[CTRL][CAL_FREEZE] = cfg_q.freeze;
    word[CTRL][CAL_OFFSET_EN] = cfg_q.offset_en;
    word[CTRL][CAL_GAIN_EN] = cfg_q.gain_en;
    word[CTRL][CAL_SKEW_EN] = cfg_q.skew_en;
    word[CTRL][CAL_DECIDED] = cfg_q.decided;
    word[CTRL][CAL_WIN_LSB+:TICAL_WIN_W] = cfg_q.win_log2;
    word[CTRL][CAL_OFFSET_STEP_LSB+:TICAL_STEP_W] = cfg_q.offset_step;
    word[CTRL][CAL_GAIN_STEP_LSB+:TICAL_STEP_W] = cfg_q.gain_step;
    word[CTRL][CAL_TRIM_STEP_LSB+:TICAL_STEP_W] = cfg_q.trim_step;
    word[SAT][CAL_SAT_LEVEL_LSB+:SAMPLE_W] = cfg_q.sat_level;
    word[SAT][CAL_SAT_COUNT_LSB+:TICAL_COUNT_W] = cfg_q.sat_count;

    // Status
    word[STATUS][TICAL_LEVEL_W-1:0] = tical_csr.level;
    word[SATURATED][SLICES-1:0] = tical_csr.saturated;
    word[UPDATES] = tical_csr.updates;

    // Per-slice arrays
    word[SLICE][CAL_SLICE_OFFSET_LSB+:OFFSET_W] = offset_q[index];
    word[SLICE][CAL_SLICE_TRIM_LSB+:TRIM_W] = trim_q[index];
    word[SLICE][CAL_SLICE_GAIN_LSB+:GAIN_W] = gain_q[index];
    word[SLICE][CAL_SLICE_MANUAL] = manual_q[index];
    word[VALUE][CAL_SLICE_OFFSET_LSB+:OFFSET_W] = cal.offset[index];
    word[VALUE][CAL_SLICE_TRIM_LSB+:CAL_VALUE_TRIM_W] = CAL_VALUE_TRIM_W'(signed'(cal.trim[index]));
    word[VALUE][CAL_SLICE_GAIN_LSB+:GAIN_W] = cal.gain[index];
  end

  always_comb begin
    for (int r = 0; r < CAL_REGS; r++) begin
      word_next[r] = (word[r] & ~write_mask) | (pwdata & write_mask);
    end
  end

  // ---------------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!presetn) begin
      cfg_q    <= CAL_RESET;
      manual_q <= '0;
      offset_q <= {SLICES{OFFSET_RESET}};
      gain_q   <= {SLICES{GAIN_RESET}};
      trim_q   <= '0;
    end else begin
      if (write[CTRL]) begin
        cfg_q.enable      <= word_next[CTRL][CAL_ENABLE];
        cfg_q.freeze      <= word_next[CTRL][CAL_FREEZE];
        cfg_q.offset_en   <= word_next[CTRL][CAL_OFFSET_EN];
        cfg_q.gain_en     <= word_next[CTRL][CAL_GAIN_EN];
        cfg_q.skew_en     <= word_next[CTRL][CAL_SKEW_EN];
        cfg_q.decided     <= word_next[CTRL][CAL_DECIDED];
        cfg_q.win_log2    <= word_next[CTRL][CAL_WIN_LSB+:TICAL_WIN_W];
        cfg_q.offset_step <= word_next[CTRL][CAL_OFFSET_STEP_LSB+:TICAL_STEP_W];
        cfg_q.gain_step   <= word_next[CTRL][CAL_GAIN_STEP_LSB+:TICAL_STEP_W];
        cfg_q.trim_step   <= word_next[CTRL][CAL_TRIM_STEP_LSB+:TICAL_STEP_W];
      end

      if (write[SAT]) begin
        cfg_q.sat_level <= word_next[SAT][CAL_SAT_LEVEL_LSB+:SAMPLE_W];
        cfg_q.sat_count <= word_next[SAT][CAL_SAT_COUNT_LSB+:TICAL_COUNT_W];
      end

      if (write[SLICE]) begin
        offset_q[index] <= word_next[SLICE][CAL_SLICE_OFFSET_LSB+:OFFSET_W];
        trim_q[index]   <= word_next[SLICE][CAL_SLICE_TRIM_LSB+:TRIM_W];
        gain_q[index]   <= word_next[SLICE][CAL_SLICE_GAIN_LSB+:GAIN_W];
        manual_q[index] <= word_next[SLICE][CAL_SLICE_MANUAL];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Calibration settings
  // ---------------------------------------------------------------------------
  assign tical_csr.cfg    = cfg_q;
  assign tical_csr.manual = manual_q;
  assign tical_csr.offset = offset_q;
  assign tical_csr.gain   = gain_q;
  assign tical_csr.trim   = trim_q;

  // Read-only registers never get a write strobe
  logic unused_write;
  assign unused_write = ^{write[STATUS], write[SATURATED], write[UPDATES], write[VALUE]};

endmodule
