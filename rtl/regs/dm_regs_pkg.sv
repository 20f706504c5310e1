// =============================================================================
// dm_regs_pkg.sv : register map, field layout and reset values
// =============================================================================

package dm_regs_pkg;

  import dm_pkg::*;
  import dm_tical_pkg::tical_cfg_t;
  import dm_monitor_pkg::hist_cfg_t;
  import dm_monitor_pkg::SNR_LOG2_W;

  // ---------------------------------------------------------------------------
  // Register selects
  // ---------------------------------------------------------------------------
  typedef enum int {
    REG_ID,
    REG_CTRL,
    REG_DP_CTRL,
    REG_UPDATE,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_LOS_THRESH,
    REG_LOS_TIME,
    REG_SLICER_THR_LO,
    REG_SLICER_THR_MID,
    REG_SLICER_THR_HI,
    REG_SLICER_CFG,
    REG_PRBS_CFG,
    REG_PRBS_ERRORS,
    REG_PRBS_BEATS,
    REG_PRBS_CTRL,
    REG_OUT_STATUS,
    REG_OUT_DROPS,
    REG_OUT_CTRL,
    REG_PI_MANUAL,
    REG_INGRESS_SLICE,
    REG_SKEW_TRIM,
    REG_COEF_CMD,
    REG_COEF_STATUS,
    REG_SHADOW_CURSOR,
    REG_STAGING_CURSOR,
    REG_ACTIVE_CURSOR,
    REG_PRESET_CURSOR,
    REG_PRESET_SEL,
    REG_SHADOW_COEF,
    REG_STAGING_COEF,
    REG_ACTIVE_COEF,
    REG_PRESET_COEF,
    REG_CDR_CTRL,
    REG_CDR_GAIN,
    REG_CDR_OFFSET,
    REG_CDR_FREQ,
    REG_CDR_PHASE,
    REG_ADAPT_CTRL,
    REG_ADAPT_INIT,
    REG_ADAPT_TARGET,
    REG_ADAPT_UPDATES,
    REG_SEQ_CTRL,
    REG_SEQ_LOCK,
    REG_SEQ_FREQ,
    REG_SEQ_TIME,
    REG_SEQ_LIMIT,
    REG_SEQ_STATUS,
    REG_SEQ_RELOCKS,
    REG_SEQ_CMD,
    REG_SEQ_LOCK_TIME,
    REG_SEQ_RANK,
    REG_SEQ_EARLY,
    REG_SEQ_SCORE01,
    REG_SEQ_SCORE23,
    REG_MLSE_CTRL,
    REG_MLSE_CFG,
    REG_MLSE_MERGES,
    REG_MLSE_VECTORS,
    REG_MLSE_CMD,
    REG_LEVEL_CTRL,
    REG_LEVEL_INIT,
    REG_LEVEL_CMD,
    REG_LEVEL_TABLE,
    REG_LEVEL_WIDE,
    REG_CAL_CTRL,
    REG_CAL_SAT,
    REG_CAL_STATUS,
    REG_CAL_SATURATED,
    REG_CAL_UPDATES,
    REG_CAL_SLICE,
    REG_CAL_VALUE,
    REG_MON_CMD,
    REG_HIST_CFG,
    REG_HIST_POS,
    REG_HIST_STATUS,
    REG_HIST_INDEX,
    REG_HIST_DATA,
    REG_SNR_CFG,
    REG_MON_VECTORS,
    REG_MON_LOW_REL,
    REG_MON_MLSE_VECTORS,
    REG_MON_DISAGREE,
    REG_MON_MERGES,
    REG_MON_RELOCKS,
    REG_MON_LOS_EVENTS,
    REG_SNR_SIGNAL_LO,
    REG_SNR_SIGNAL_HI,
    REG_SNR_ERROR_LO,
    REG_SNR_ERROR_HI,
    REG_SNR_RESULT,
    REG_COUNT
  } reg_e;

  typedef logic [REG_COUNT-1:0] reg_sel_t;

  // Coefficient bank registers, handled by dm_regs_coef
  localparam int COEF_FIRST = REG_COEF_CMD;
  localparam int COEF_REGS = REG_PRESET_COEF - REG_COEF_CMD + 1;

  // The loop registers are one run of selects, handled by dm_regs_loops
  localparam int LOOP_FIRST = REG_CDR_CTRL;
  localparam int LOOP_REGS = REG_SEQ_SCORE23 - REG_CDR_CTRL + 1;

  // Calibration and monitor registers, handled by dm_regs_cal and dm_regs_monitor
  localparam int CAL_FIRST = REG_CAL_CTRL;
  localparam int CAL_REGS = REG_CAL_VALUE - REG_CAL_CTRL + 1;
  localparam int MON_FIRST = REG_MON_CMD;
  localparam int MON_REGS = REG_SNR_RESULT - REG_MON_CMD + 1;

  // ---------------------------------------------------------------------------
  // Byte offsets
  // ---------------------------------------------------------------------------
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_DP_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_UPDATE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOS_THRESH = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOS_TIME = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLICER_THR_LO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLICER_THR_MID = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLICER_THR_HI = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_SLICER_CFG = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_PRBS_CFG = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_PRBS_ERRORS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_PRBS_BEATS = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_PRBS_CTRL = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_OUT_STATUS = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_OUT_DROPS = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_OUT_CTRL = 12'h058;
  localparam logic [APB_ADDR_W-1:0] ADDR_PI_MANUAL = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_COEF_CMD = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_COEF_STATUS = 12'h074;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHADOW_CURSOR = 12'h078;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAGING_CURSOR = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE_CURSOR = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_PRESET_CURSOR = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_PRESET_SEL = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_INGRESS_SLICE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_SKEW_TRIM = 12'h180;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHADOW_COEF = 12'h200;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAGING_COEF = 12'h280;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE_COEF = 12'h300;
  localparam logic [APB_ADDR_W-1:0] ADDR_PRESET_COEF = 12'h380;
  localparam logic [APB_ADDR_W-1:0] ADDR_CDR_CTRL = 12'h400;
  localparam logic [APB_ADDR_W-1:0] ADDR_CDR_GAIN = 12'h404;
  localparam logic [APB_ADDR_W-1:0] ADDR_CDR_OFFSET = 12'h408;
  localparam logic [APB_ADDR_W-1:0] ADDR_CDR_FREQ = 12'h40C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CDR_PHASE = 12'h410;
  localparam logic [APB_ADDR_W-1:0] ADDR_ADAPT_CTRL = 12'h500;
  localparam logic [APB_ADDR_W-1:0] ADDR_ADAPT_INIT = 12'h504;
  localparam logic [APB_ADDR_W-1:0] ADDR_ADAPT_TARGET = 12'h508;
  localparam logic [APB_ADDR_W-1:0] ADDR_ADAPT_UPDATES = 12'h50C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_CTRL = 12'h600;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_LOCK = 12'h604;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_FREQ = 12'h608;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_TIME = 12'h60C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_LIMIT = 12'h610;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_STATUS = 12'h614;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_RELOCKS = 12'h618;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_CMD = 12'h61C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_LOCK_TIME = 12'h620;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_RANK = 12'h624;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_EARLY = 12'h628;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_SCORE01 = 12'h62C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SEQ_SCORE23 = 12'h630;
  localparam logic [APB_ADDR_W-1:0] ADDR_MLSE_CTRL = 12'h700;
  localparam logic [APB_ADDR_W-1:0] ADDR_MLSE_CFG = 12'h704;
  localparam logic [APB_ADDR_W-1:0] ADDR_MLSE_MERGES = 12'h708;
  localparam logic [APB_ADDR_W-1:0] ADDR_MLSE_VECTORS = 12'h70C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MLSE_CMD = 12'h710;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEVEL_CTRL = 12'h740;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEVEL_INIT = 12'h744;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEVEL_CMD = 12'h748;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEVEL_TABLE = 12'h780;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEVEL_WIDE = 12'hB00;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_CTRL = 12'h800;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_SAT = 12'h804;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_STATUS = 12'h808;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_SATURATED = 12'h80C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_UPDATES = 12'h810;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_SLICE = 12'h880;
  localparam logic [APB_ADDR_W-1:0] ADDR_CAL_VALUE = 12'h900;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_CMD = 12'hA00;
  localparam logic [APB_ADDR_W-1:0] ADDR_HIST_CFG = 12'hA04;
  localparam logic [APB_ADDR_W-1:0] ADDR_HIST_POS = 12'hA08;
  localparam logic [APB_ADDR_W-1:0] ADDR_HIST_STATUS = 12'hA0C;
  localparam logic [APB_ADDR_W-1:0] ADDR_HIST_INDEX = 12'hA10;
  localparam logic [APB_ADDR_W-1:0] ADDR_HIST_DATA = 12'hA14;
  localparam logic [APB_ADDR_W-1:0] ADDR_SNR_CFG = 12'hA20;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_VECTORS = 12'hA40;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_LOW_REL = 12'hA44;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_MLSE_VECTORS = 12'hA48;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_DISAGREE = 12'hA4C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_MERGES = 12'hA58;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_RELOCKS = 12'hA5C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MON_LOS_EVENTS = 12'hA60;
  localparam logic [APB_ADDR_W-1:0] ADDR_SNR_SIGNAL_LO = 12'hA64;
  localparam logic [APB_ADDR_W-1:0] ADDR_SNR_SIGNAL_HI = 12'hA68;
  localparam logic [APB_ADDR_W-1:0] ADDR_SNR_ERROR_LO = 12'hA6C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SNR_ERROR_HI = 12'hA70;
  localparam logic [APB_ADDR_W-1:0] ADDR_SNR_RESULT = 12'hA74;

  // Per-slice arrays are 32 words of 4 bytes, one 128-byte block each. The
  // level table fills the first half of its block.
  localparam int WORD_LSB = 2;
  localparam int BLOCK_LSB = WORD_LSB + SLICE_W;

  // ---------------------------------------------------------------------------
  // Register addresses
  // ---------------------------------------------------------------------------
  function automatic logic [APB_ADDR_W-1:0] reg_address(reg_e r);
    case (r)
      REG_ID:                return ADDR_ID;
      REG_CTRL:              return ADDR_CTRL;
      REG_DP_CTRL:           return ADDR_DP_CTRL;
      REG_UPDATE:            return ADDR_UPDATE;
      REG_STATUS:            return ADDR_STATUS;
      REG_IRQ_STATUS:        return ADDR_IRQ_STATUS;
      REG_IRQ_ENABLE:        return ADDR_IRQ_ENABLE;
      REG_LOS_THRESH:        return ADDR_LOS_THRESH;
      REG_LOS_TIME:          return ADDR_LOS_TIME;
      REG_SLICER_THR_LO:     return ADDR_SLICER_THR_LO;
      REG_SLICER_THR_MID:    return ADDR_SLICER_THR_MID;
      REG_SLICER_THR_HI:     return ADDR_SLICER_THR_HI;
      REG_SLICER_CFG:        return ADDR_SLICER_CFG;
      REG_PRBS_CFG:          return ADDR_PRBS_CFG;
      REG_PRBS_ERRORS:       return ADDR_PRBS_ERRORS;
      REG_PRBS_BEATS:        return ADDR_PRBS_BEATS;
      REG_PRBS_CTRL:         return ADDR_PRBS_CTRL;
      REG_OUT_STATUS:        return ADDR_OUT_STATUS;
      REG_OUT_DROPS:         return ADDR_OUT_DROPS;
      REG_OUT_CTRL:          return ADDR_OUT_CTRL;
      REG_PI_MANUAL:         return ADDR_PI_MANUAL;
      REG_COEF_CMD:          return ADDR_COEF_CMD;
      REG_COEF_STATUS:       return ADDR_COEF_STATUS;
      REG_SHADOW_CURSOR:     return ADDR_SHADOW_CURSOR;
      REG_STAGING_CURSOR:    return ADDR_STAGING_CURSOR;
      REG_ACTIVE_CURSOR:     return ADDR_ACTIVE_CURSOR;
      REG_PRESET_CURSOR:     return ADDR_PRESET_CURSOR;
      REG_PRESET_SEL:        return ADDR_PRESET_SEL;
      REG_INGRESS_SLICE:     return ADDR_INGRESS_SLICE;
      REG_SKEW_TRIM:         return ADDR_SKEW_TRIM;
      REG_SHADOW_COEF:       return ADDR_SHADOW_COEF;
      REG_STAGING_COEF:      return ADDR_STAGING_COEF;
      REG_ACTIVE_COEF:       return ADDR_ACTIVE_COEF;
      REG_PRESET_COEF:       return ADDR_PRESET_COEF;
      REG_CDR_CTRL:          return ADDR_CDR_CTRL;
      REG_CDR_GAIN:          return ADDR_CDR_GAIN;
      REG_CDR_OFFSET:        return ADDR_CDR_OFFSET;
      REG_CDR_FREQ:          return ADDR_CDR_FREQ;
      REG_CDR_PHASE:         return ADDR_CDR_PHASE;
      REG_ADAPT_CTRL:        return ADDR_ADAPT_CTRL;
      REG_ADAPT_INIT:        return ADDR_ADAPT_INIT;
      REG_ADAPT_TARGET:      return ADDR_ADAPT_TARGET;
      REG_ADAPT_UPDATES:     return ADDR_ADAPT_UPDATES;
      REG_SEQ_CTRL:          return ADDR_SEQ_CTRL;
      REG_SEQ_LOCK:          return ADDR_SEQ_LOCK;
      REG_SEQ_FREQ:          return ADDR_SEQ_FREQ;
      REG_SEQ_TIME:          return ADDR_SEQ_TIME;
      REG_SEQ_LIMIT:         return ADDR_SEQ_LIMIT;
      REG_SEQ_STATUS:        return ADDR_SEQ_STATUS;
      REG_SEQ_RELOCKS:       return ADDR_SEQ_RELOCKS;
      REG_SEQ_CMD:           return ADDR_SEQ_CMD;
      REG_SEQ_LOCK_TIME:     return ADDR_SEQ_LOCK_TIME;
      REG_SEQ_RANK:          return ADDR_SEQ_RANK;
      REG_SEQ_EARLY:         return ADDR_SEQ_EARLY;
      REG_SEQ_SCORE01:       return ADDR_SEQ_SCORE01;
      REG_SEQ_SCORE23:       return ADDR_SEQ_SCORE23;
      REG_MLSE_CTRL:         return ADDR_MLSE_CTRL;
      REG_MLSE_CFG:          return ADDR_MLSE_CFG;
      REG_MLSE_MERGES:       return ADDR_MLSE_MERGES;
      REG_MLSE_VECTORS:      return ADDR_MLSE_VECTORS;
      REG_MLSE_CMD:          return ADDR_MLSE_CMD;
      REG_LEVEL_CTRL:        return ADDR_LEVEL_CTRL;
      REG_LEVEL_INIT:        return ADDR_LEVEL_INIT;
      REG_LEVEL_CMD:         return ADDR_LEVEL_CMD;
      REG_LEVEL_TABLE:       return ADDR_LEVEL_TABLE;
      REG_LEVEL_WIDE:        return ADDR_LEVEL_WIDE;
      REG_CAL_CTRL:          return ADDR_CAL_CTRL;
      REG_CAL_SAT:           return ADDR_CAL_SAT;
      REG_CAL_STATUS:        return ADDR_CAL_STATUS;
      REG_CAL_SATURATED:     return ADDR_CAL_SATURATED;
      REG_CAL_UPDATES:       return ADDR_CAL_UPDATES;
      REG_CAL_SLICE:         return ADDR_CAL_SLICE;
      REG_CAL_VALUE:         return ADDR_CAL_VALUE;
      REG_MON_CMD:           return ADDR_MON_CMD;
      REG_HIST_CFG:          return ADDR_HIST_CFG;
      REG_HIST_POS:          return ADDR_HIST_POS;
      REG_HIST_STATUS:       return ADDR_HIST_STATUS;
      REG_HIST_INDEX:        return ADDR_HIST_INDEX;
      REG_HIST_DATA:         return ADDR_HIST_DATA;
      REG_SNR_CFG:           return ADDR_SNR_CFG;
      REG_MON_VECTORS:       return ADDR_MON_VECTORS;
      REG_MON_LOW_REL:       return ADDR_MON_LOW_REL;
      REG_MON_MLSE_VECTORS:  return ADDR_MON_MLSE_VECTORS;
      REG_MON_DISAGREE:      return ADDR_MON_DISAGREE;
      REG_MON_MERGES:        return ADDR_MON_MERGES;
      REG_MON_RELOCKS:       return ADDR_MON_RELOCKS;
      REG_MON_LOS_EVENTS:    return ADDR_MON_LOS_EVENTS;
      REG_SNR_SIGNAL_LO:     return ADDR_SNR_SIGNAL_LO;
      REG_SNR_SIGNAL_HI:     return ADDR_SNR_SIGNAL_HI;
      REG_SNR_ERROR_LO:      return ADDR_SNR_ERROR_LO;
      REG_SNR_ERROR_HI:      return ADDR_SNR_ERROR_HI;
      REG_SNR_RESULT:        return ADDR_SNR_RESULT;
      default:               return '0;
    endcase
  endfunction

  // Address bits that select the entry of an array, 0 for a single register
  function automatic int reg_index_w(reg_e r);
    if (r inside {REG_INGRESS_SLICE, REG_SKEW_TRIM, REG_SHADOW_COEF, REG_STAGING_COEF,
                  REG_ACTIVE_COEF, REG_PRESET_COEF, REG_CAL_SLICE, REG_CAL_VALUE}) begin
      return SLICE_W;
    end
    if (r == REG_LEVEL_TABLE) begin
      return LEVEL_INDEX_W;
    end
    if (r == REG_LEVEL_WIDE) begin
      return LEVEL_WIDE_INDEX_W;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Access types
  // ---------------------------------------------------------------------------
  function automatic reg_sel_t one_hot(reg_e r);
    return reg_sel_t'(1) << r;
  endfunction

  localparam reg_sel_t READ_ONLY = one_hot(
      REG_ID
  ) | one_hot(
      REG_STATUS
  ) | one_hot(
      REG_PRBS_ERRORS
  ) | one_hot(
      REG_PRBS_BEATS
  ) | one_hot(
      REG_OUT_STATUS
  ) | one_hot(
      REG_OUT_DROPS
  ) | one_hot(
      REG_COEF_STATUS
  ) | one_hot(
      REG_ACTIVE_CURSOR
  ) | one_hot(
      REG_PRESET_CURSOR
  ) | one_hot(
      REG_ACTIVE_COEF
  ) | one_hot(
      REG_PRESET_COEF
  ) | one_hot(
      REG_CDR_FREQ
  ) | one_hot(
      REG_CDR_PHASE
  ) | one_hot(
      REG_ADAPT_TARGET
  ) | one_hot(
      REG_ADAPT_UPDATES
  ) | one_hot(
      REG_SEQ_STATUS
  ) | one_hot(
      REG_SEQ_RELOCKS
  ) | one_hot(
      REG_SEQ_LOCK_TIME
  ) | one_hot(
      REG_SEQ_SCORE01
  ) | one_hot(
      REG_SEQ_SCORE23
  ) | one_hot(
      REG_MLSE_MERGES
  ) | one_hot(
      REG_MLSE_VECTORS
  ) | one_hot(
      REG_CAL_STATUS
  ) | one_hot(
      REG_CAL_SATURATED
  ) | one_hot(
      REG_CAL_UPDATES
  ) | one_hot(
      REG_CAL_VALUE
  ) | one_hot(
      REG_HIST_STATUS
  ) | one_hot(
      REG_HIST_DATA
  ) | one_hot(
      REG_MON_VECTORS
  ) | one_hot(
      REG_MON_LOW_REL
  ) | one_hot(
      REG_MON_MLSE_VECTORS
  ) | one_hot(
      REG_MON_DISAGREE
  ) | one_hot(
      REG_MON_MERGES
  ) | one_hot(
      REG_MON_RELOCKS
  ) | one_hot(
      REG_MON_LOS_EVENTS
  ) | one_hot(
      REG_SNR_SIGNAL_LO
  ) | one_hot(
      REG_SNR_SIGNAL_HI
  ) | one_hot(
      REG_SNR_ERROR_LO
  ) | one_hot(
      REG_SNR_ERROR_HI
  ) | one_hot(
      REG_SNR_RESULT
  );

  // ---------------------------------------------------------------------------
  // Field positions
  // ---------------------------------------------------------------------------
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h444D_0100;

  localparam int CTRL_LANE_EN = 0;
  localparam int CTRL_OUT_EN = 1;
  localparam int CTRL_PRBS_EN = 2;
  localparam int CTRL_HOST_LOCK = 3;
  localparam int CTRL_COEF_OWNER = 8;

  localparam int DP_PRECODE_EN = 0;
  localparam int DP_PATH_MLSE = 1;
  localparam int DP_THR_DERIVED = 2;

  localparam int CMD_APPLY = 0;
  localparam int CMD_CLEAR = 0;
  localparam int CMD_COMMIT = 0;
  localparam int CMD_PUBLISH = 1;
  localparam int CMD_INDEX_LSB = 4;
  localparam int CMD_INIT = 0;
  localparam int CMD_RELOCK = 0;

  localparam int STATUS_LOS = 0;
  localparam int STATUS_PRBS_LOCK = 1;
  localparam int STATUS_LOCKED = 2;
  localparam int STATUS_PATH_MLSE = 3;
  localparam int STATUS_OWNER = 4;
  localparam int STATUS_COMMIT_PENDING = 5;
  localparam int STATUS_LANE_RESET = 6;
  localparam int STATUS_OUT_ACTIVE = 7;
  localparam int STATUS_SEQ_BANK = 8;

  localparam int LOS_LOW_LSB = 0;
  localparam int LOS_HIGH_LSB = 8;
  localparam int LOS_WIN_LSB = 0;
  localparam int LOS_ASSERT_LSB = 8;
  localparam int LOS_RELEASE_LSB = 16;
  localparam int SLICER_SCALE_LSB = 0;
  localparam int SLICER_MARGIN_LSB = 16;
  localparam int SLICER_FOLLOW = 31;

  localparam int COEF_STATUS_PENDING = 0;
  localparam int COEF_STATUS_SOURCE = 1;
  localparam int COEF_STATUS_COUNT = 16;
  localparam int PRESET_SEL_INDEX_LSB = 0;

  localparam int SLICE_OFFSET_LSB = 0;
  localparam int SLICE_GAIN_LSB = 16;
  localparam int SLICE_ALIGN = 31;

  localparam int CDR_FREEZE = 0;
  localparam int CDR_UPDATE_LSB = 4;
  localparam int CDR_MAX_STEP_LSB = 8;
  localparam int CDR_KP_ACQ_LSB = 0;
  localparam int CDR_KI_ACQ_LSB = 8;
  localparam int CDR_KP_TRK_LSB = 16;
  localparam int CDR_KI_TRK_LSB = 24;

  localparam int ADAPT_FREEZE = 0;
  localparam int ADAPT_ALPHA_EN = 1;
  localparam int ADAPT_DITHER = 2;
  localparam int ADAPT_MU_LSB = 4;
  localparam int ADAPT_MU_TARGET_LSB = 8;
  localparam int ADAPT_COMMIT_LSB = 12;
  localparam int ADAPT_GEAR_MU_LSB = 16;
  localparam int ADAPT_GEAR_TARGET_LSB = 20;
  localparam int ADAPT_GEAR_TIME_LSB = 24;
  localparam int ADAPT_SCALE_LSB = 0;
  localparam int ADAPT_ALPHA_LSB = 16;
  localparam int ADAPT_BETA_LSB = 24;

  localparam int SEQ_AUTO = 0;
  localparam int SEQ_MLSE = 1;
  localparam int SEQ_PRBS_LOL = 2;
  localparam int SEQ_TRACK = 3;
  localparam int SEQ_WIN_LSB = 0;
  localparam int SEQ_DRIFT_LSB = 8;
  localparam int SEQ_THRESH_LSB = 16;
  localparam int SEQ_STEP_LSB = 0;
  localparam int SEQ_BINS_LSB = 16;
  localparam int SEQ_DWELL_LSB = 0;
  localparam int SEQ_LOCK_GOOD_LSB = 8;
  localparam int SEQ_TRAIN_LSB = 16;
  localparam int SEQ_MLSE_LSB = 24;
  localparam int SEQ_TIMEOUT_LSB = 0;
  localparam int SEQ_LOL_LSB = 8;
  localparam int SEQ_STATE_LSB = 0;
  localparam int SEQ_CAUSE_LSB = 4;
  localparam int SEQ_BIN_LSB = 8;
  localparam int SEQ_PRESET_LSB = 12;
  localparam int SEQ_LAST_LSB = 16;
  localparam int SEQ_LAST_VALID = 18;
  localparam int SEQ_ORDER_LSB = 24;
  localparam int SEQ_RANK_COUNT_LSB = 0;
  localparam int SEQ_RANK_LOG2_LSB = 4;
  localparam int SEQ_RANK_STEP_LSB = 8;
  localparam int SEQ_EARLY_THRESH_LSB = 0;
  localparam int SEQ_EARLY_START_LSB = 16;
  localparam int SEQ_SCORE_LOW_LSB = 0;
  localparam int SEQ_SCORE_HIGH_LSB = 16;

  localparam int MLSE_ENABLE = 0;
  localparam int MLSE_STATES_LSB = 8;
  localparam int MLSE_STATES_W = 4;
  localparam int MLSE_MARGIN_LSB = 0;
  localparam int MLSE_SHIFT_LSB = 16;

  localparam int LEVEL_FREEZE = 0;
  localparam int LEVEL_STEP_LSB = 4;
  localparam int LEVEL_SCALE_LSB = 0;
  localparam int LEVEL_ALPHA_LSB = 16;
  localparam int LEVEL_BETA_LSB = 24;

  localparam int CAL_ENABLE = 0;
  localparam int CAL_FREEZE = 1;
  localparam int CAL_OFFSET_EN = 4;
  localparam int CAL_GAIN_EN = 5;
  localparam int CAL_SKEW_EN = 6;
  localparam int CAL_DECIDED = 7;
  localparam int CAL_WIN_LSB = 8;
  localparam int CAL_OFFSET_STEP_LSB = 16;
  localparam int CAL_GAIN_STEP_LSB = 20;
  localparam int CAL_TRIM_STEP_LSB = 24;
  localparam int CAL_SAT_LEVEL_LSB = 0;
  localparam int CAL_SAT_COUNT_LSB = 16;
  localparam int CAL_SLICE_OFFSET_LSB = 0;
  localparam int CAL_SLICE_TRIM_LSB = 8;
  localparam int CAL_SLICE_GAIN_LSB = 16;
  localparam int CAL_SLICE_MANUAL = 31;
  localparam int CAL_VALUE_TRIM_W = 8;  // trim sign-extended through its byte

  localparam int MON_SNAPSHOT = 0;
  localparam int MON_CLEAR = 1;
  localparam int MON_HIST_START = 2;
  localparam int HIST_BASE_LSB = 0;
  localparam int HIST_SHIFT_LSB = 12;
  localparam int HIST_LOG2_LSB = 16;
  localparam int HIST_FIRST_LSB = 0;
  localparam int HIST_LAST_LSB = 8;
  localparam int HIST_STRIDE_LSB = 16;
  localparam int SNR_DB_LSB = 0;
  localparam int SNR_WINDOWS_LSB = 16;

  localparam int COEF_INDEX_W = CURSOR_W + 1;
  localparam logic [COEF_INDEX_W-1:0] COEF_INDEX_CURSOR = COEF_INDEX_W'(TAPS);

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam logic [LOS_LEVEL_W-1:0] LOS_LOW_RESET = 8'd4;
  localparam logic [LOS_LEVEL_W-1:0] LOS_HIGH_RESET = 8'd8;
  localparam logic [LOS_WIN_W-1:0] LOS_WIN_RESET = 4'd8;
  localparam logic [LOS_COUNT_W-1:0] LOS_ASSERT_RESET = 8'd4;
  localparam logic [LOS_COUNT_W-1:0] LOS_RELEASE_RESET = 8'd4;

  localparam logic [Y_W-1:0] THR_LO_RESET = 10'h380;
  localparam logic [Y_W-1:0] THR_MID_RESET = 10'h000;
  localparam logic [Y_W-1:0] THR_HI_RESET = 10'h080;
  localparam logic [SCALE_W-1:0] SCALE_RESET = 9'd64;
  localparam logic [MARGIN_W-1:0] MARGIN_RESET = 9'd16;
  localparam logic FOLLOW_RESET = 1'b1;

  localparam logic [PRBS_BURST_W-1:0] BURST_RESET = 9'd64;

  localparam logic [OFFSET_W-1:0] OFFSET_RESET = '0;
  localparam logic [GAIN_W-1:0] GAIN_RESET = GAIN_W'(GAIN_UNITY);

  localparam logic [MLSE_MARGIN_W-1:0] MLSE_MARGIN_RESET = 11'd64;
  localparam logic [MLSE_SHIFT_W-1:0] MLSE_SHIFT_RESET = 3'd3;

  localparam logic LEVEL_FREEZE_RESET = 1'b1;
  localparam logic [LEVEL_STEP_W-1:0] LEVEL_STEP_RESET = 3'd5;
  localparam logic [SCALE_W-1:0] LEVEL_SCALE_RESET = 9'd64;
  localparam logic [ALPHA_W-1:0] LEVEL_ALPHA_RESET = 8'd0;
  localparam logic [BETA_W-1:0] LEVEL_BETA_RESET = 8'd0;

  localparam tical_cfg_t CAL_RESET = '{
      enable: 1'b0,
      freeze: 1'b0,
      offset_en: 1'b1,
      gain_en: 1'b1,
      skew_en: 1'b1,
      decided: 1'b1,
      win_log2: 4'd12,
      offset_step: 3'd2,
      gain_step: 3'd2,
      trim_step: 3'd2,
      sat_level: 8'd120,
      sat_count: 16'd256
  };

  localparam hist_cfg_t HIST_RESET = '{
      base: 10'h200,
      shift: 3'd2,
      log2: 5'd16,
      first: 8'd0,
      last: 8'd255,
      stride: 8'd1
  };

  localparam logic [SNR_LOG2_W-1:0] SNR_LOG2_RESET = 5'd16;

  localparam cdr_cfg_t CDR_RESET = '{
      freeze: 1'b0,
      update_log2: 3'd2,
      max_step: 6'd32,
      kp_acq: 5'd2,
      ki_acq: 5'd9,
      kp_trk: 5'd5,
      ki_trk: 5'd13,
      offset: '0
  };

  localparam adapt_cfg_t ADAPT_RESET = '{
      freeze: 1'b0,
      alpha_en: 1'b1,
      dither: 1'b0,
      mu: 4'd12,
      mu_target: 4'd6,
      commit_log2: 4'd8,
      gear_mu: 4'd3,
      gear_target: 4'd3,
      gear_time: 8'd56,
      init_scale: 9'd64,
      init_alpha: 8'd0,
      init_beta: 8'd0
  };

  // The ranking and early-fail values are provisional. They are set once the
  // acquisition sweeps have chosen them.
  localparam logic [SEQ_RANK_COUNT_W-1:0] SEQ_RANK_COUNT_RESET = 3'd4;
  localparam logic [SEQ_RANK_LOG2_W-1:0] SEQ_RANK_LOG2_RESET = 4'd8;
  localparam logic [SEQ_RANK_STEP_W-1:0] SEQ_RANK_STEP_RESET = 6'd32;
  localparam logic [SEQ_THRESH_W-1:0] SEQ_EARLY_THRESH_RESET = 16'd2400;
  localparam logic [SEQ_WINDOWS_W-1:0] SEQ_EARLY_START_RESET = 8'd1;

  localparam seq_cfg_t SEQ_RESET = '{
      auto_en: 1'b0,
      mlse: 1'b1,
      prbs_lol: 1'b0,
      track: 1'b1,
      win_log2: 4'd8,
      drift: 8'd16,
      thresh: 16'd1229,
      freq_step: 16'd3500,
      bin_count: 4'd11,
      dwell: 8'd8,
      lock_good: 8'd2,
      train: 8'd16,
      mlse_windows: 8'd4,
      phase_timeout: 8'd16,
      lol_count: 8'd4,
      rank_count: SEQ_RANK_COUNT_RESET,
      rank_log2: SEQ_RANK_LOG2_RESET,
      rank_step: SEQ_RANK_STEP_RESET,
      early_thresh: SEQ_EARLY_THRESH_RESET,
      early_start: SEQ_EARLY_START_RESET
  };

endpackage
