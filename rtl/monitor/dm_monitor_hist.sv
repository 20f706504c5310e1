// =============================================================================
// dm_monitor_hist.sv : FFE output histogram in a 1R1W RAM
// =============================================================================

module dm_monitor_hist
  import dm_pkg::*;
  import dm_monitor_pkg::*;
#(
    parameter int LANES = LANE_WIDTH_DEFAULT
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  early_valid,
    input  logic        [     LANES-1:0][Y_W-1:0] early_y,
    input  hist_cfg_t                             cfg,
    input  logic                                  start,
    input  logic                                  index_write,
    input  logic        [HIST_BIN_W-1:0]          index_data,
    input  logic                                  data_read,
    output hist_state_e                           state,
    output logic        [HIST_BIN_W-1:0]          index,
    output logic        [   COUNT_W-1:0]          data
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int POSITION_W = $clog2(LANES);
  localparam int NEXT_W = POSITION_FIELD + 1;
  localparam int DIFF_W = Y_W + 1;
  localparam int WORD_BITS = HIST_PAIR * COUNT_W;
  localparam int FLUSH_W = $clog2(HIST_FLUSH_CYCLES);
  localparam logic [POSITION_FIELD-1:0] LAST_FIELD = POSITION_FIELD'(LANES - 1);
  localparam logic [HIST_BIN_W-1:0] LAST_BIN = HIST_BIN_W'(HIST_BINS - 1);

  typedef logic [HIST_PAIR-1:0][COUNT_W-1:0] word_t;

  function automatic logic [POSITION_W-1:0] clamp_position(input logic [POSITION_FIELD-1:0] value);
    return (value > LAST_FIELD) ? LAST_FIELD[POSITION_W-1:0] : value[POSITION_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Collection control
  // ---------------------------------------------------------------------------
  hist_state_e                      state_q;
  logic        [           Y_W-1:0] base_q;
  logic        [  HIST_SHIFT_W-1:0] shift_q;
  logic        [   HIST_LOG2_W-1:0] log2_q;
  logic        [    POSITION_W-1:0] first_q;
  logic        [    POSITION_W-1:0] last_q;
  logic        [POSITION_FIELD-1:0] stride_q;
  logic        [   HIST_WORD_W-1:0] sweep_q;
  logic        [ HIST_REMAIN_W-1:0] remain_q;
  logic        [    POSITION_W-1:0] position_q;
  logic        [       FLUSH_W-1:0] flush_q;
  logic                             take;
  logic        [        NEXT_W-1:0] next_position;

  assign take = (state_q == HIST_COLLECT) && early_valid;
  assign next_position = NEXT_W'(position_q) + NEXT_W'(stride_q);

  // Settings are taken with the start command and hold for the whole run.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q    <= HIST_IDLE;
      base_q     <= '0;
      shift_q    <= '0;
      log2_q     <= '0;
      first_q    <= '0;
      last_q     <= '0;
      stride_q   <= '0;
      sweep_q    <= '0;
      remain_q   <= '0;
      position_q <= '0;
      flush_q    <= '0;
    end else if (start) begin
      state_q  <= HIST_CLEAR;
      base_q   <= cfg.base;
      shift_q  <= cfg.shift;
      log2_q   <= cfg.log2;
      first_q  <= clamp_position(cfg.first);
      last_q   <= clamp_position(cfg.last);
      stride_q <= cfg.stride;
      sweep_q  <= '0;
    end else begin
      case (state_q)
        HIST_CLEAR: begin
          sweep_q <= sweep_q + 1'b1;
          if (sweep_q == '1) begin
            state_q    <= HIST_COLLECT;
            remain_q   <= HIST_REMAIN_W'((64'd1 << log2_q) - 1);
            position_q <= first_q;
          end
        end
        HIST_COLLECT: begin
          if (take) begin
            remain_q   <= remain_q - 1'b1;
            position_q <= (next_position > NEXT_W'(last_q)) ? first_q : POSITION_W'(next_position);
            if (remain_q == '0) begin
              state_q <= HIST_FLUSH;
              flush_q <= FLUSH_W'(HIST_FLUSH_CYCLES - 1);
            end
          end
        end
        HIST_FLUSH: begin
          flush_q <= flush_q - 1'b1;
          if (flush_q == '0) begin
            state_q <= HIST_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Sample pipeline
  // ---------------------------------------------------------------------------
  // Stage a holds the selected sample, stage b its bin, and stage c the bin
  // whose word is being read. A start flushes every stage.
  logic                         a_valid_q;
  logic signed [       Y_W-1:0] a_y_q;
  logic                         b_valid_q;
  logic        [HIST_BIN_W-1:0] b_bin_q;
  logic                         c_valid_q;
  logic        [HIST_BIN_W-1:0] c_bin_q;
  logic signed [    DIFF_W-1:0] offset;
  logic        [    DIFF_W-1:0] scaled;
  logic        [HIST_BIN_W-1:0] bin;

  assign offset = DIFF_W'(a_y_q) - DIFF_W'(signed'(base_q));
  assign scaled = unsigned'(offset) >> shift_q;

  always_comb begin
    if (offset < 0) begin
      bin = '0;
    end else if (scaled > DIFF_W'(LAST_BIN)) begin
      bin = LAST_BIN;
    end else begin
      bin = HIST_BIN_W'(scaled);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      a_valid_q <= take;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    a_y_q   <= early_y[position_q];
    b_bin_q <= bin;
    c_bin_q <= b_bin_q;
  end

  // ---------------------------------------------------------------------------
  // Bin update with forwarding
  // ---------------------------------------------------------------------------
  // Two samples in a row in one word read that word in the cycle of its
  // write, and the RAM returns an undefined word then. The word written at
  // the last edge is forwarded to the next sample in place of the read.
  logic                    rd_en;
  logic  [HIST_WORD_W-1:0] rd_addr;
  word_t                   rd_word;
  logic                    wr_en;
  logic  [HIST_WORD_W-1:0] wr_addr;
  word_t                   wr_word;
  logic                    forward_valid_q;
  logic  [HIST_WORD_W-1:0] forward_addr_q;
  word_t                   forward_word_q;
  logic  [HIST_WORD_W-1:0] c_word;
  word_t                   old_word;
  word_t                   new_word;

  assign c_word   = c_bin_q[HIST_BIN_W-1:1];
  assign old_word = (forward_valid_q && forward_addr_q == c_word) ? forward_word_q : rd_word;

  always_comb begin
    new_word = old_word;
    new_word[c_bin_q[0]] = old_word[c_bin_q[0]] + 1'b1;
  end

  always_comb begin
    if (state_q == HIST_CLEAR) begin
      wr_en   = 1'b1;
      wr_addr = sweep_q;
      wr_word = '0;
    end else begin
      wr_en   = c_valid_q;
      wr_addr = c_word;
      wr_word = new_word;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      forward_valid_q <= 1'b0;
    end else begin
      forward_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    forward_addr_q <= c_word;
    forward_word_q <= new_word;
  end

  // Samples own the read port while they run, the host index otherwise
  assign rd_en   = b_valid_q || (state_q == HIST_DONE);
  assign rd_addr = b_valid_q ? b_bin_q[HIST_BIN_W-1:1] : index[HIST_BIN_W-1:1];

  dm_ram_1r1w #(
      .WIDTH(WORD_BITS),
      .DEPTH(HIST_WORDS)
  ) u_bins (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_word),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_word)
  );

  // ---------------------------------------------------------------------------
  // Host index and read data
  // ---------------------------------------------------------------------------
  logic ready_q;
  logic half_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index   <= '0;
      ready_q <= 1'b0;
    end else begin
      if (index_write) begin
        index <= index_data;
      end else if (data_read) begin
        index <= index + 1'b1;
      end
      ready_q <= (state_q == HIST_DONE) && !start;
    end
  end

  always_ff @(posedge clk) begin
    half_q <= index[0];
  end

  // DONE shows once the read port holds a word of the finished run.
  assign state = (state_q == HIST_DONE && !ready_q) ? HIST_FLUSH : state_q;
  assign data  = ready_q ? rd_word[half_q] : '0;

endmodule
