// =============================================================================
// dm_monitor_snr.sv : signal and error power against the target levels
// =============================================================================

module dm_monitor_snr
  import dm_pkg::*;
  import dm_monitor_pkg::*;
#(
    parameter int LANES  = LANE_WIDTH_DEFAULT,
    parameter int STATES = MLSE_STATES
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       late_valid,
    input  logic        [        LANES-1:0][  Y_W-1:0] late_y,
    input  logic        [        LANES-1:0][SYM_W-1:0] late_sym,
    input  logic        [      SCALE_W-1:0]            scale,
    input  logic        [      ALPHA_W-1:0]            alpha,
    input  logic signed [       BETA_W-1:0]            beta,
    input  logic        [   SNR_LOG2_W-1:0]            window_log2,
    output logic        [    SNR_SUM_W-1:0]            signal,
    output logic        [    SNR_SUM_W-1:0]            error,
    output logic        [     SNR_DB_W-1:0]            db,
    output logic        [SNR_WINDOWS_W-1:0]            windows
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int POSITION_W = $clog2(LANES);
  localparam int WINDOW_COUNT_W = SNR_LOG2_MAX;
  localparam int PRODUCT_W = SCALE_W + SNR_LEVEL_W;
  localparam int ALPHA3_W = ALPHA_W + 2;
  localparam int DIFF_W = LOG2_W + 1;
  localparam int CONSTANT_W = DB_PER_OCTAVE_W + 1;
  localparam int DB_PRODUCT_W = DIFF_W + CONSTANT_W;
  localparam int DB_SHIFT = LOG2_FRAC + LOG2_FRAC - SNR_DB_FRAC;
  localparam int DB_ROUND_W = DB_PRODUCT_W - DB_SHIFT;
  localparam int DB_MAX = (1 << (SNR_DB_W - 1)) - 1;
  localparam int DB_MIN = -(1 << (SNR_DB_W - 1));
  localparam int ALPHA_FRAC = 8;
  localparam logic signed [DB_PRODUCT_W-1:0] DB_HALF = DB_PRODUCT_W'(64'sd1 << (DB_SHIFT - 1));

  // Stages from the window sums to the product: four in each log2 unit, the
  // difference and the product
  localparam int RESULT_DEPTH = 6;

  // The eight-state target reaches back two symbols, so the position starts
  // at 2 there. Its error can reach 4,339, whose square needs a 25-bit term.
  localparam bit WIDE = STATES == MLSE_WIDE_STATES;
  localparam int FIRST = WIDE ? 2 : 1;
  localparam int ERROR_TERM_W = WIDE ? SNR_TERM_W + 1 : SNR_TERM_W;

  localparam logic [POSITION_W-1:0] FIRST_POSITION = POSITION_W'(FIRST);
  localparam logic [POSITION_W-1:0] LAST_POSITION = POSITION_W'(LANES - 1);

  typedef logic signed [SNR_LEVEL_W-1:0] level_t;

  // ---------------------------------------------------------------------------
  // Stage 0: position, window and sample
  // ---------------------------------------------------------------------------
  logic [    POSITION_W-1:0] position_q;
  logic [WINDOW_COUNT_W-1:0] count_q;
  logic [    SNR_LOG2_W-1:0] log2_q;
  logic [    SNR_LOG2_W-1:0] setting;
  logic [    SNR_LOG2_W-1:0] log2_now;
  logic [WINDOW_COUNT_W-1:0] last_count;
  logic                      last;

  always_comb begin
    if (window_log2 < SNR_LOG2_W'(SNR_LOG2_MIN)) begin
      setting = SNR_LOG2_W'(SNR_LOG2_MIN);
    end else if (window_log2 > SNR_LOG2_W'(SNR_LOG2_MAX)) begin
      setting = SNR_LOG2_W'(SNR_LOG2_MAX);
    end else begin
      setting = window_log2;
    end
  end

  // The window length is read with the first sample of a window.
  assign log2_now   = (count_q == '0) ? setting : log2_q;
  assign last_count = WINDOW_COUNT_W'((64'd1 << log2_now) - 1);
  assign last       = count_q == last_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position_q <= FIRST_POSITION;
      count_q    <= '0;
      log2_q     <= SNR_LOG2_W'(SNR_LOG2_MIN);
    end else if (late_valid) begin
      position_q <= (position_q == LAST_POSITION) ? FIRST_POSITION : position_q + 1'b1;
      count_q    <= last ? '0 : count_q + 1'b1;
      log2_q     <= log2_now;
    end
  end

  logic                      valid_0;
  logic                      last_0;
  logic signed [    Y_W-1:0] y_0;
  logic        [  SYM_W-1:0] current_0;
  logic        [  SYM_W-1:0] previous_0;
  logic        [SCALE_W-1:0] scale_0;
  logic        [ALPHA_W-1:0] alpha_0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_0 <= 1'b0;
      last_0  <= 1'b0;
    end else begin
      valid_0 <= late_valid;
      last_0  <= late_valid && last;
    end
  end

  always_ff @(posedge clk) begin
    y_0        <= late_y[position_q];
    current_0  <= late_sym[position_q];
    previous_0 <= late_sym[position_q-1'b1];
    scale_0    <= scale;
    alpha_0    <= alpha;
  end

  // Beta term of the eight-state target, 0 in the four-state build
  level_t beta_term;

  if (WIDE) begin : g_beta
    localparam int BETA3_W = BETA_W + 2;

    logic        [  SYM_W-1:0] before_0;
    logic signed [ BETA_W-1:0] beta_0;
    logic signed [BETA3_W-1:0] beta_magnitude;

    always_ff @(posedge clk) begin
      before_0 <= late_sym[position_q-POSITION_W'(2)];
      beta_0   <= beta;
    end

    assign beta_magnitude = before_0[0] ^ before_0[1] ? BETA3_W'(beta_0) :
                            BETA3_W'(beta_0) + (BETA3_W'(beta_0) <<< 1);
    assign beta_term = before_0[1] ? level_t'(beta_magnitude) : -level_t'(beta_magnitude);
  end else begin : g_no_beta
    logic unused_beta;

    assign unused_beta = ^beta;
    assign beta_term   = '0;
  end

  // ---------------------------------------------------------------------------
  // Stage 1: 256 a + alpha a' + beta a''
  // ---------------------------------------------------------------------------
  logic        [ALPHA3_W-1:0] alpha_magnitude;
  level_t                     alpha_term;
  level_t                     current_term;
  logic                       valid_1;
  logic                       last_1;
  logic signed [     Y_W-1:0] y_1;
  logic        [ SCALE_W-1:0] scale_1;
  level_t                     level_1;

  // Levels -3, -1, +1 and +3: the MSB is the sign, equal bits mean magnitude 3
  assign alpha_magnitude = previous_0[0] ^ previous_0[1] ? ALPHA3_W'(alpha_0) :
                           ALPHA3_W'(alpha_0) + ALPHA3_W'({alpha_0, 1'b0});
  assign alpha_term = previous_0[1] ? level_t'(alpha_magnitude) : -level_t'(alpha_magnitude);

  always_comb begin
    case (current_0)
      SYM_M3:  current_term = -level_t'(3 << ALPHA_FRAC);
      SYM_M1:  current_term = -level_t'(1 << ALPHA_FRAC);
      SYM_P1:  current_term = level_t'(1 << ALPHA_FRAC);
      default: current_term = level_t'(3 << ALPHA_FRAC);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
      last_1  <= 1'b0;
    end else begin
      valid_1 <= valid_0;
      last_1  <= last_0;
    end
  end

  always_ff @(posedge clk) begin
    y_1     <= y_0;
    scale_1 <= scale_0;
    level_1 <= current_term + alpha_term + beta_term;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: L (256 a + alpha a')
  // ---------------------------------------------------------------------------
  logic                        valid_2;
  logic                        last_2;
  logic signed [      Y_W-1:0] y_2;
  logic signed [PRODUCT_W-1:0] product_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
      last_2  <= 1'b0;
    end else begin
      valid_2 <= valid_1;
      last_2  <= last_1;
    end
  end

  always_ff @(posedge clk) begin
    y_2       <= y_1;
    product_2 <= signed'({1'b0, scale_1}) * PRODUCT_W'(level_1);
  end

  // ---------------------------------------------------------------------------
  // Stage 3: rounded target and error
  // ---------------------------------------------------------------------------
  logic signed [SNR_TARGET_W-1:0] target;
  logic                           valid_3;
  logic                           last_3;
  logic signed [SNR_TARGET_W-1:0] target_3;
  logic signed [ SNR_ERROR_W-1:0] error_3;

  assign target = SNR_TARGET_W'((product_2 + PRODUCT_W'(1 << (ALPHA_FRAC - 1))) >>> ALPHA_FRAC);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_3 <= 1'b0;
      last_3  <= 1'b0;
    end else begin
      valid_3 <= valid_2;
      last_3  <= last_2;
    end
  end

  always_ff @(posedge clk) begin
    target_3 <= target;
    error_3  <= SNR_ERROR_W'(y_2) - SNR_ERROR_W'(target);
  end

  // ---------------------------------------------------------------------------
  // Stage 4: squares
  // ---------------------------------------------------------------------------
  logic                    valid_4;
  logic                    last_4;
  logic [  SNR_TERM_W-1:0] signal_term_4;
  logic [ERROR_TERM_W-1:0] error_term_4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_4 <= 1'b0;
      last_4  <= 1'b0;
    end else begin
      valid_4 <= valid_3;
      last_4  <= last_3;
    end
  end

  always_ff @(posedge clk) begin
    signal_term_4 <= SNR_TERM_W'(target_3 * target_3);
    error_term_4  <= ERROR_TERM_W'(error_3 * error_3);
  end

  // ---------------------------------------------------------------------------
  // Stage 5: accumulate
  // ---------------------------------------------------------------------------
  logic [SNR_SUM_W-1:0] signal_sum_q;
  logic [SNR_SUM_W-1:0] error_sum_q;
  logic [SNR_SUM_W-1:0] signal_next;
  logic [SNR_SUM_W-1:0] error_next;
  logic [SNR_SUM_W-1:0] signal_window_q;
  logic [SNR_SUM_W-1:0] error_window_q;
  logic                 window_end_q;

  assign signal_next = signal_sum_q + SNR_SUM_W'(signal_term_4);
  assign error_next  = error_sum_q + SNR_SUM_W'(error_term_4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      signal_sum_q    <= '0;
      error_sum_q     <= '0;
      signal_window_q <= '0;
      error_window_q  <= '0;
      window_end_q    <= 1'b0;
    end else begin
      window_end_q <= valid_4 && last_4;
      if (valid_4) begin
        signal_sum_q <= last_4 ? '0 : signal_next;
        error_sum_q  <= last_4 ? '0 : error_next;
      end
      if (valid_4 && last_4) begin
        signal_window_q <= signal_next;
        error_window_q  <= error_next;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Logarithms
  // ---------------------------------------------------------------------------
  // The window sums hold for at least 2**SNR_LOG2_MIN cycles, longer than the
  // result pipeline, so only the window end travels with it.
  logic [LOG2_W-1:0] signal_log;
  logic [LOG2_W-1:0] error_log;
  logic              signal_zero;
  logic              error_zero;

  dm_monitor_log2 u_signal_log2 (
      .clk   (clk),
      .value (signal_window_q),
      .result(signal_log),
      .zero  (signal_zero)
  );

  dm_monitor_log2 u_error_log2 (
      .clk   (clk),
      .value (error_window_q),
      .result(error_log),
      .zero  (error_zero)
  );

  logic [RESULT_DEPTH-1:0] result_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_q <= '0;
    end else begin
      result_q <= {result_q[RESULT_DEPTH-2:0], window_end_q};
    end
  end

  // ---------------------------------------------------------------------------
  // dB value
  // ---------------------------------------------------------------------------
  logic signed [      DIFF_W-1:0] difference_q;
  logic                           signal_zero_q;
  logic                           error_zero_q;
  logic signed [DB_PRODUCT_W-1:0] product_q;
  logic                           signal_zero_2q;
  logic                           error_zero_2q;
  logic signed [  DB_ROUND_W-1:0] db_round;
  logic        [    SNR_DB_W-1:0] db_value;

  always_ff @(posedge clk) begin
    difference_q   <= DIFF_W'(signal_log) - DIFF_W'(error_log);
    signal_zero_q  <= signal_zero;
    error_zero_q   <= error_zero;
    product_q      <= DB_PRODUCT_W'(difference_q) * DB_PRODUCT_W'(CONSTANT_W'(DB_PER_OCTAVE));
    signal_zero_2q <= signal_zero_q;
    error_zero_2q  <= error_zero_q;
  end

  assign db_round = DB_ROUND_W'((product_q + DB_HALF) >>> DB_SHIFT);

  always_comb begin
    if (error_zero_2q || db_round > DB_ROUND_W'(DB_MAX)) begin
      db_value = SNR_DB_W'(DB_MAX);
    end else if (signal_zero_2q || db_round < DB_ROUND_W'(DB_MIN)) begin
      db_value = SNR_DB_W'(DB_MIN);
    end else begin
      db_value = SNR_DB_W'(db_round);
    end
  end

  // ---------------------------------------------------------------------------
  // Result set
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      signal  <= '0;
      error   <= '0;
      db      <= '0;
      windows <= '0;
    end else if (result_q[RESULT_DEPTH-1]) begin
      signal  <= signal_window_q;
      error   <= error_window_q;
      db      <= db_value;
      windows <= windows + 1'b1;
    end
  end

endmodule
