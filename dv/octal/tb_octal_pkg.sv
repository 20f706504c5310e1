// =============================================================================
// tb_octal_pkg.sv : geometry, DPI functions and fields of the octal test
// =============================================================================

`timescale 1ns / 10ps

package tb_octal_pkg;

  import dm_pkg::*;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int LANE_COUNT = 8;
  localparam int WIDTH      = 32;
  localparam int ADC_W      = WIDTH * SAMPLE_W;
  localparam int TDATA_W    = WIDTH * SYM_W;
  localparam int TUSER_W    = WIDTH + TUSER_STATUS_W;
  localparam int TRIMS_W    = SLICES * TRIM_W;
  localparam int CURSOR     = 8;

  // Cold-start settings of the datasheet, the same on every profile
  localparam int COLD_SCALE    = 68;
  localparam int COLD_LOS_LOW  = 16;
  localparam int COLD_LOS_HIGH = 24;

  typedef virtual tb_octal_if #(.LANES(WIDTH)) octal_vif_t;

  // ---------------------------------------------------------------------------
  // DPI
  // ---------------------------------------------------------------------------
  import "DPI-C" function int unsigned tb_octal_rand(input int lane);
  import "DPI-C" function int tb_octal_addr(input string name);
  import "DPI-C" function real tb_octal_snr_point(input int profile);
  import "DPI-C" function int tb_octal_open(input int lane, input int profile,
                                            input int unsigned seed, input int width,
                                            input real snr_db);
  import "DPI-C" function void tb_octal_timing(input int lane, input real ppm, input real phase);
  import "DPI-C" function string tb_octal_profile_name(input int profile);
  import "DPI-C" function void tb_octal_mismatch(input int lane, input real offset_lsb,
                                                 input real gain, input real skew_ui);
  import "DPI-C" function void tb_octal_los(input int lane, input int on);
  import "DPI-C" function void tb_octal_step(input int lane, input longint cycle,
                                             input int pi_code, input bit [TRIMS_W-1:0] skew_trim,
                                             output bit [ADC_W-1:0] samples);
  import "DPI-C" function int tb_octal_design(input int lane, input int cursor);
  import "DPI-C" function int tb_octal_design_coef(input int lane, input int tap);
  import "DPI-C" function int tb_octal_design_scale(input int lane);
  import "DPI-C" function int tb_octal_design_target(input int lane, input int cursor,
                                                     input real alpha);
  import "DPI-C" function int tb_octal_target_coef(input int lane, input int tap);
  import "DPI-C" function int tb_octal_target_scale(input int lane);
  import "DPI-C" function real tb_octal_point_alpha(input int profile);
  import "DPI-C" function void tb_octal_check(input int lane, input int on);
  import "DPI-C" function longint tb_octal_bits(input int lane);
  import "DPI-C" function longint tb_octal_errors(input int lane);
  import "DPI-C" function longint tb_octal_skipped(input int lane);
  import "DPI-C" function void tb_octal_cal_value(input int lane, input int slice,
                                                  input int unsigned word);
  import "DPI-C" function real tb_octal_cal_residual(input int lane, input int kind);
  import "DPI-C" function int tb_octal_digest_open(input string path, input longint window);
  import "DPI-C" function void tb_octal_ports(input int lane, input longint cycle, input int tvalid,
                                              input bit [TDATA_W-1:0] tdata,
                                              input bit [TUSER_W-1:0] tuser, input int pi_code,
                                              input bit [TRIMS_W-1:0] skew_trim, input int irq,
                                              input int apb_status, input int unsigned prdata);
  import "DPI-C" function void tb_octal_note(input int lane, input longint cycle, input string what,
                                             input int unsigned a, input int unsigned b,
                                             input int unsigned c, input int unsigned d);
  import "DPI-C" function void tb_octal_digest_close();
  import "DPI-C" function longint tb_octal_compare(input string expected_path, input string run_path,
                                                   input int lane, input longint touched);

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------
  localparam int unsigned LANE_EN      = 32'h0000_0001;
  localparam int unsigned OUT_EN       = 32'h0000_0002;
  localparam int unsigned PRBS_EN      = 32'h0000_0004;
  localparam int unsigned THR_DERIVED  = 32'h0000_0004;
  localparam int unsigned APPLY        = 32'h0000_0001;
  localparam int unsigned RELOCK       = 32'h0000_0001;
  localparam int unsigned ST_LOS       = 32'h0000_0001;
  localparam int unsigned ST_PRBS_LOCK = 32'h0000_0002;
  localparam int unsigned ST_LOCKED    = 32'h0000_0004;
  localparam int unsigned IRQ_ALL      = 32'h0000_007f;

  // LOS_CHANGE, PRBS_CHANGE, OUT_DROP, LOCK_CHANGE and RELOCK
  localparam int unsigned IRQ_UPSET    = 32'h0000_0067;

  localparam int unsigned CAL_ENABLE   = 32'h0000_0001;
  localparam int unsigned CAL_ALL_EN   = 32'h0000_0070;
  localparam int unsigned CAL_DECIDED  = 32'h0000_0080;

  localparam int          FREQ_STEP_224 = 3500;
  localparam int          FREQ_BINS     = 11;

  function automatic int unsigned put(int lsb, int width, longint value);
    return int'((value & ((longint'(1) << width) - 1)) << lsb);
  endfunction

  function automatic int take(int unsigned word, int lsb, int width);
    return int'((word >> lsb) & ((32'd1 << width) - 1));
  endfunction

  function automatic string state_name(int state);
    case (seq_state_e'(state))
      SEQ_DISABLED:    return "disabled";
      SEQ_WAIT_SIGNAL: return "wait for signal";
      SEQ_FREQ_SEARCH: return "frequency search";
      SEQ_PHASE_LOCK:  return "phase lock";
      SEQ_TRAIN:       return "FFE training";
      SEQ_MLSE_ENABLE: return "MLSE enable";
      SEQ_LOCKED:      return "locked";
      SEQ_RANK:        return "preset ranking";
      default:         return "unknown";
    endcase
  endfunction

endpackage
