// =============================================================================
// dm_bt_int.h : internal state of the bit-true lane model
// =============================================================================
#ifndef DM_BT_INT_H
#define DM_BT_INT_H

#include "dm_bt.h"
#include "../../sw/dm_lane_regs.h"

// -----------------------------------------------------------------------------
// Loop register fields, as (lsb, mask) for bt_field
// -----------------------------------------------------------------------------
#define BT_CDR_FREEZE          0, DM_CDR_CTRL_FREEZE
#define BT_CDR_UPDATE_LOG2     DM_CDR_CTRL_UPDATE_LOG2_LSB, DM_CDR_CTRL_UPDATE_LOG2_MASK
#define BT_CDR_MAX_STEP        DM_CDR_CTRL_MAX_STEP_LSB, DM_CDR_CTRL_MAX_STEP_MASK
#define BT_CDR_KP_ACQ          DM_CDR_GAIN_KP_ACQ_LSB, DM_CDR_GAIN_KP_ACQ_MASK
#define BT_CDR_KI_ACQ          DM_CDR_GAIN_KI_ACQ_LSB, DM_CDR_GAIN_KI_ACQ_MASK
#define BT_CDR_KP_TRK          DM_CDR_GAIN_KP_TRK_LSB, DM_CDR_GAIN_KP_TRK_MASK
#define BT_CDR_KI_TRK          DM_CDR_GAIN_KI_TRK_LSB, DM_CDR_GAIN_KI_TRK_MASK
#define BT_ADAPT_FREEZE        0, DM_ADAPT_CTRL_FREEZE
#define BT_ADAPT_ALPHA_EN      1, DM_ADAPT_CTRL_ALPHA_EN
#define BT_ADAPT_DITHER        2, DM_ADAPT_CTRL_DITHER
#define BT_ADAPT_MU            DM_ADAPT_CTRL_MU_LSB, DM_ADAPT_CTRL_MU_MASK
#define BT_ADAPT_MU_TARGET     DM_ADAPT_CTRL_MU_TARGET_LSB, DM_ADAPT_CTRL_MU_TARGET_MASK
#define BT_ADAPT_COMMIT_LOG2   DM_ADAPT_CTRL_COMMIT_LOG2_LSB, DM_ADAPT_CTRL_COMMIT_LOG2_MASK
#define BT_ADAPT_GEAR_MU       DM_ADAPT_CTRL_GEAR_MU_LSB, DM_ADAPT_CTRL_GEAR_MU_MASK
#define BT_ADAPT_GEAR_TARGET   DM_ADAPT_CTRL_GEAR_TARGET_LSB, DM_ADAPT_CTRL_GEAR_TARGET_MASK
#define BT_ADAPT_GEAR_TIME     DM_ADAPT_CTRL_GEAR_TIME_LSB, DM_ADAPT_CTRL_GEAR_TIME_MASK
#define BT_INIT_SCALE          DM_ADAPT_SCALE_LSB, DM_ADAPT_SCALE_MASK
#define BT_INIT_ALPHA          DM_ADAPT_ALPHA_LSB, DM_ADAPT_ALPHA_MASK
#define BT_SEQ_AUTO            0, DM_SEQ_CTRL_AUTO
#define BT_SEQ_MLSE            1, DM_SEQ_CTRL_MLSE
#define BT_SEQ_PRBS_LOL        2, DM_SEQ_CTRL_PRBS_LOL
#define BT_SEQ_TRACK           3, DM_SEQ_CTRL_TRACK
#define BT_SEQ_WIN_LOG2        DM_SEQ_LOCK_WIN_LOG2_LSB, DM_SEQ_LOCK_WIN_LOG2_MASK
#define BT_SEQ_DRIFT           DM_SEQ_LOCK_DRIFT_LSB, DM_SEQ_LOCK_DRIFT_MASK
#define BT_SEQ_THRESH          DM_SEQ_LOCK_THRESH_LSB, DM_SEQ_LOCK_THRESH_MASK
#define BT_SEQ_STEP            DM_SEQ_FREQ_STEP_LSB, DM_SEQ_FREQ_STEP_MASK
#define BT_SEQ_BINS            DM_SEQ_FREQ_BINS_LSB, DM_SEQ_FREQ_BINS_MASK
#define BT_SEQ_DWELL           DM_SEQ_TIME_DWELL_LSB, DM_SEQ_TIME_DWELL_MASK
#define BT_SEQ_LOCK_GOOD       DM_SEQ_TIME_LOCK_GOOD_LSB, DM_SEQ_TIME_LOCK_GOOD_MASK
#define BT_SEQ_TRAIN           DM_SEQ_TIME_TRAIN_LSB, DM_SEQ_TIME_TRAIN_MASK
#define BT_SEQ_MLSE_WINDOWS    DM_SEQ_TIME_MLSE_LSB, DM_SEQ_TIME_MLSE_MASK
#define BT_SEQ_PHASE_TIMEOUT   DM_SEQ_LIMIT_PHASE_TIMEOUT_LSB, DM_SEQ_LIMIT_PHASE_TIMEOUT_MASK
#define BT_SEQ_LOL_COUNT       DM_SEQ_LIMIT_LOL_COUNT_LSB, DM_SEQ_LIMIT_LOL_COUNT_MASK
#define BT_RANK_COUNT          DM_SEQ_RANK_COUNT_LSB, DM_SEQ_RANK_COUNT_MASK
#define BT_RANK_LOG2           DM_SEQ_RANK_LOG2_LSB, DM_SEQ_RANK_LOG2_MASK
#define BT_RANK_STEP           DM_SEQ_RANK_STEP_LSB, DM_SEQ_RANK_STEP_MASK
#define BT_EARLY_THRESH        DM_SEQ_EARLY_THRESH_LSB, DM_SEQ_EARLY_THRESH_MASK
#define BT_EARLY_START         DM_SEQ_EARLY_START_LSB, DM_SEQ_EARLY_START_MASK
#define BT_FIELD(word, field)  bt_field((word), field)

// Bits that hold state in the registers without a mask in the header
#define BT_SEQ_LOCK_MASK       (DM_SEQ_LOCK_WIN_LOG2_MASK | DM_SEQ_LOCK_DRIFT_MASK | \
                                DM_SEQ_LOCK_THRESH_MASK)
#define BT_SEQ_FREQ_MASK       (DM_SEQ_FREQ_STEP_MASK | DM_SEQ_FREQ_BINS_MASK)
#define BT_SEQ_TIME_MASK       (DM_SEQ_TIME_DWELL_MASK | DM_SEQ_TIME_LOCK_GOOD_MASK | \
                                DM_SEQ_TIME_TRAIN_MASK | DM_SEQ_TIME_MLSE_MASK)
#define BT_SEQ_STATUS_MASK     (DM_SEQ_STATUS_STATE_MASK | DM_SEQ_STATUS_CAUSE_MASK | \
                                DM_SEQ_STATUS_BIN_MASK | DM_SEQ_STATUS_PRESET_MASK | \
                                DM_SEQ_STATUS_LAST_MASK | DM_SEQ_STATUS_LAST_VALID | \
                                DM_SEQ_STATUS_ORDER_MASK)
#define BT_ADAPT_TARGET_MASK   (DM_ADAPT_SCALE_MASK | DM_ADAPT_ALPHA_MASK)

// -----------------------------------------------------------------------------
// Eight-state build
// -----------------------------------------------------------------------------
// BETA shares bits 31:24 in ADAPT_INIT, ADAPT_TARGET and LEVEL_INIT. The
// fields exist only in the eight-state build, the other two in both.
#define BT_BETA_LSB            24
#define BT_BETA_MASK           0xFF000000u
#define BT_INIT_BETA           BT_BETA_LSB, BT_BETA_MASK
#define BT_MLSE_STATES_LSB     8
#define BT_MLSE_STATES_MASK    0x00000F00u
#define BT_LEVEL_WIDE(i)       (0xB00u + DM_ARRAY_STRIDE * (unsigned)(i))
#define BT_LEVEL_WIDE_ENTRIES  64
#define BT_LEVEL_ENTRIES_MAX   BT_LEVEL_WIDE_ENTRIES

// -----------------------------------------------------------------------------
// Sizes
// -----------------------------------------------------------------------------
#define VEC_RING       256
#define VEC_MASK       (VEC_RING - 1)
#define CYC_RING       1024
#define CYC_MASK       (CYC_RING - 1)
#define IMG_RING       16
#define IMG_MASK       (IMG_RING - 1)
#define FIFO_BEATS     5
#define PRBS_WORDS     (2 * DM_BT_LANES_MAX / 32)
#define LINE_RING      8
#define LINE_MASK      (LINE_RING - 1)
#define LOS_AT         6                     // vector at the LOS accumulator
#define LOS_LAG        3                     // LOS accumulator to STATUS.LOS
#define LOS_RUN_MAX    255
#define PRBS_LOCK_LAG  4                     // decoder edge to STATUS.PRBS_LOCK
#define PRBS_COUNT_LAG 5                     // decoder edge to the counters
#define HIST_RING      16                    // per-cycle MLSE enable and table
#define HIST_MASK      (HIST_RING - 1)
#define MLSE_BLOCK     32
#define MLSE_STEPS     64
#define MLSE_WARMUP    16
#define AT_MLSE_DECIDE 10                    // the model runs the MLSE of v here

#define LOOP_RING      128                   // held adaptation windows
#define LOOP_MASK      (LOOP_RING - 1)
#define DET_RING       32                    // latency plus the longest update period
#define DET_MASK       (DET_RING - 1)
#define CDR_DET_LATENCY 6                    // det(c) joins the sum at edge c + 6, as dm_pkg
#define CDR_DET_SHIFT  6                     // y times d back to y units, as dm_pkg
#define DRIFT_LIMIT    (1 << 19)             // P is limited to +-2**19 for the lock test
#define ADAPT_HOLD     64                    // cycles without updates after a reload
#define MLSE_FILL      64                    // cycles from MLSE on to the path move
#define DITHER_RAMP    4                     // alpha offset of the dither, in alpha LSB
#define DITHER_SETTLE  256                   // cycles before a count
#define DITHER_COUNT   4096                  // cycles of a count
#define DITHER_POSITIONS 32                  // positions counted per vector
#define SET_AT_FFE     11                    // commit request to its set at the FFE output
#define PRESETS        4                     // FFE preset list
#define RANK_LOG2_MIN  4
#define RANK_LOG2_MAX  10
#define SCORE_MAX      0xFFFF

// -----------------------------------------------------------------------------
// Coefficient set
// -----------------------------------------------------------------------------
typedef struct {
  int16_t coef[DM_BT_TAPS];
  int     cursor;
} bt_set_t;

// -----------------------------------------------------------------------------
// Settings that travel with a vector
// -----------------------------------------------------------------------------
typedef struct {
  uint32_t align;                   // one bit per slice
  int      offset[DM_BT_SLICES];
  int      gain[DM_BT_SLICES];
  int      precode;
  int      thr_derived;
  int      thr[3];                  // lo, mid, hi
  int      scale;                   // L in place of SCALE when follow is set
  int      follow;
  int      margin;
  int      prbs_en;
  int      burst;
  int      los_low;
  int      los_high;
  int      los_win_log2;
  int      los_assert;
  int      los_release;
  int      path_mlse;
  int      mlse_margin;
  int      mlse_shift;
} bt_cfg_t;

// -----------------------------------------------------------------------------
// Per-vector results
// -----------------------------------------------------------------------------
typedef struct {
  int64_t  number;
  int      computed;
  int8_t   raw[DM_BT_LANES_MAX];
  int8_t   c[DM_BT_LANES_MAX];
  uint32_t rail;                    // positions 0 to 31 corrected from a code at a rail
  int16_t  y[DM_BT_LANES_MAX];
  uint8_t  slicer_sym[DM_BT_LANES_MAX];
  uint8_t  slicer_rel[DM_BT_LANES_MAX];
  uint8_t  mlse_sym[DM_BT_LANES_MAX];
  uint8_t  mlse_rel[DM_BT_LANES_MAX];
  int      mlse_ran;                // enabled, neighbours valid, no rst_n to v + 10
  int      mlse_merges;
  int      decoded;
  uint8_t  sym[DM_BT_LANES_MAX];    // after the path select
  uint8_t  rel[DM_BT_LANES_MAX];
  uint32_t tdata[DM_BT_TDATA_WORDS];
  uint32_t rel_words[DM_BT_TUSER_WORDS];
  int      mlse;
  int      carry_sym;               // decoder state after this vector
  int      carry_rel;
  int      prbs_counted;            // checked while locked
  uint32_t prbs_errors;
  int      prbs_lock_after;
  bt_cfg_t cfg;
  bt_set_t set;
} bt_vec_t;

// -----------------------------------------------------------------------------
// Readable state of one cycle, for tolerant reads
// -----------------------------------------------------------------------------
typedef struct {
  int64_t  cycle;
  uint32_t status;
  uint32_t irq_status;
  uint32_t irq_enable;
  int      presetn;
  uint32_t prbs_errors;
  uint32_t prbs_beats;
  uint32_t occupancy;
  uint32_t out_drops;
  uint32_t coef_status;
  bt_set_t active;
  bt_set_t preset[PRESETS];
  uint32_t cdr_freq;
  uint32_t cdr_phase;
  uint32_t adapt_target;
  uint32_t adapt_updates;
  uint32_t seq_status;
  uint32_t seq_relocks;
  uint32_t seq_lock_time;
  uint32_t seq_score[2];            // SEQ_SCORE01 and SEQ_SCORE23
} bt_img_t;

// -----------------------------------------------------------------------------
// Output FIFO entry
// -----------------------------------------------------------------------------
typedef struct {
  int64_t  vector;
  int      status;
  uint32_t tdata[DM_BT_TDATA_WORDS];
  uint32_t tuser[DM_BT_TUSER_WORDS];
} bt_beat_t;

// -----------------------------------------------------------------------------
// Loop units
// -----------------------------------------------------------------------------
typedef struct {
  uint32_t cdr_ctrl;
  uint32_t cdr_gain;
  uint32_t cdr_offset;
  uint32_t adapt_ctrl;
  uint32_t adapt_init;
  uint32_t seq_ctrl;
  uint32_t seq_lock;
  uint32_t seq_freq;
  uint32_t seq_time;
  uint32_t seq_limit;
  uint32_t seq_rank;
  uint32_t seq_early;
  uint32_t pi_manual;
} bt_loop_regs_t;

typedef struct {
  int      y;                       // last FFE output of the previous vector
  int      d;                       // its expected value
  int      sym;                     // its symbol, 0..3
  int      sym2;                    // the symbol before it
} bt_carry_t;

typedef struct {
  bt_loop_regs_t reg;               // written values
  bt_loop_regs_t seen;              // as the units see them this cycle
  uint32_t adapt_ctrl_prev;         // ADAPT_CTRL seen in the cycle before
  int      relock_cmd;              // SEQ_CMD.RELOCK written this cycle
  int      external;                // the caller drives the bank ports

  // signals of the current cycle, from the state registers
  int      active;                  // sequencer not disabled
  int      mlse_mode;
  int      mlse_mode_prev;
  int      path;                    // path request on the MLSE
  int      late;                    // clock recovery on the late tap
  int      locked;
  int      allow;                   // adaptation allowed
  int      reload;                  // reload pulse of the banks
  int      rst_prev;
  int      owner_prev;
  int      count;                   // lock-test count of this cycle
  int      count_next;              // flags of the cycle before, counted in the next
  int      count_flags;             // flags of this cycle
  int64_t  step_p;                  // limited P of the update at this edge

  // link sequencer
  int      state;
  int      first;                   // first cycle of the state
  int      bin_first;               // first cycle of a search bin
  int      moved;                   // path moved in MLSE enable
  int      via_mlse;                // locked after MLSE enable
  int      timer;
  int64_t  window_sum;
  int64_t  drift_sum;               // D of the open window
  int64_t  last_count;              // count and D of the last window ended
  int64_t  last_drift;
  int      windows;
  int      good_run;
  int      bad_run;
  int      bin;
  int      cause;
  uint32_t relocks;
  uint32_t acq_cycles;
  uint32_t lock_time;
  int      relock_irq;
  int      lock_target[BT_LEVEL_ENTRIES_MAX]; // lock-test targets by table index
  int      lock_limit;              // largest |y - t| of a reliable position
  int      lock_sym;                // last symbol of the selected tap, a' of position 0
  int      lock_sym2;               // the symbol before it, a'' of position 0
  int      lock_slicer_scale;       // SLICER_CFG.SCALE as the sequencer sees it
  int      lock_slicer_follow;
  int      lock_scale;              // scale and alpha registered for the bounds
  int      lock_alpha;
  int      lock_beta;
  int      lock_drift;              // SEQ_LOCK.DRIFT of the cycle before
  int      hold;                    // bank hold flag of this cycle

  // preset list
  int      preset_used;             // last preset the sequencer loaded
  int      last;                    // preset in use at the last entry into locked
  int      last_valid;
  int      order[PRESETS];          // search order, formed at the end of ranking
  int      order_pos;               // position in the order of the preset searched
  int      score[PRESETS];

  // clock recovery
  int32_t  phase;                   // PH, 7.12 bits
  int      freq;                    // F
  int      update_count;            // u
  int64_t  det[DET_RING];
  int64_t  det_sum;                 // since the last update edge
  int      kp_next;                 // gains picked for the next cycle
  int      ki_next;
  int      log2_next;               // N and MAX_STEP picked for the next cycle
  int      max_step_next;
  bt_carry_t carry;                 // one set for both taps
  int      pend_valid;              // update edge ended the last cycle
  int64_t  pend_sum;                // S, gains, N and MAX_STEP of that edge
  int      pend_kp;
  int      pend_ki;
  int      pend_period;
  int      pend_max_step;
  int      pend_rank;               // ranking step of PH at the next edge, in codes

  // adaptation
  int32_t  acc[DM_BT_TAPS];         // CA[k]
  int      cursor;
  int32_t  scale_acc;               // LA
  int32_t  track_acc;               // TA, mean |y| / 2 of the early tap
  int      track_sum;               // sum of |y| over positions 0 to 31
  int      track_valid;
  int      host_set;                // MLSE enable began under host ownership
  int32_t  alpha_acc;               // AA
  int      alpha_step;              // AA step decided in the last cycle, -1, 0 or +1
  int64_t  tied_pending;            // step and pull of CA[C + 1] for the next edge
  int32_t  beta_acc;                // BA, signed
  int      beta_step;               // BA step decided in the last cycle, -1, 0 or +1
  int      beta_ramp;               // the BA step decided in the last cycle is a dither ramp
  int64_t  tied2_pending;           // step and pull of CA[C + 2] for the next edge
  int      dither_beta;             // the dither round counts and decides on BA
  int      gear_count;              // cycles left at the acquisition step
  int      gear_now;                // gear active in the current cycle
  int      alpha_ramp;              // the AA step decided in the last cycle is a dither ramp
  int      dither_phase;
  int      dither_timer;
  int      dither_pop;              // low-margin flags of the last late-tap vector
  int      count_high;              // low-margin counts at alpha + and - the offset
  int      count_low;
  uint32_t updates;
  int      position;
  uint8_t  position_of[LOOP_RING];
  int8_t   window[LOOP_RING][DM_BT_TAPS];
  int      commit_count;            // m, before the COMMIT_LOG2 mask
  int      sequence;                // a write sequence is open
  int64_t  last_reload;
} bt_loops_t;

// -----------------------------------------------------------------------------
// Model
// -----------------------------------------------------------------------------
struct dm_bt {
  int      lanes;
  int      states;                  // MLSE_STATES of the build, 4 or 8
  int      level_entries;           // 16 or 64
  int      first_position;          // learning, adaptation and SNR positions start here
  uint32_t options;
  int64_t  cycle;
  int      rst_n;
  int      presetn;
  int      sampled;

  // reset history
  int64_t  last_low[CYC_RING];      // latest cycle <= c with rst_n low

  // register file, written values
  uint32_t ctrl;
  uint32_t dp_ctrl;
  int      thr[3];
  uint32_t slicer_cfg;
  uint32_t irq_status;
  uint32_t irq_enable;
  uint32_t los_thresh;
  uint32_t los_time;
  uint32_t prbs_cfg;
  uint32_t pi_manual;
  uint32_t slice[DM_BT_SLICES];
  uint32_t skew[DM_BT_SLICES];
  uint32_t mlse_ctrl;
  uint32_t mlse_cfg;
  uint32_t level_ctrl;
  uint32_t level_init;

  // active copies of shadowed fields
  uint32_t act_dp_ctrl;
  int      act_thr[3];
  uint32_t act_slicer_cfg;
  uint32_t act_slice[DM_BT_SLICES];
  uint32_t act_mlse_cfg;

  // register outputs, per cycle
  uint8_t  pi_hist[CYC_RING];
  int8_t   trim_hist[4][DM_BT_SLICES];

  // events of the current cycle
  uint32_t irq_events;
  uint32_t irq_clear;
  int      prbs_clear_req;          // write in this cycle
  int      prbs_clear_now;          // acts in this cycle
  int      drop_clear_req;
  int      drop_clear_now;
  uint32_t ctrl_seen;               // CTRL as the lane sees it this cycle
  uint32_t ctrl_seen_prev;
  uint32_t prbs_cfg_seen;
  uint32_t irq_unknown;
  int      mlse_clear_req;
  uint32_t mlse_ctrl_seen;
  uint32_t level_ctrl_seen;

  // coefficient banks
  bt_set_t active;
  bt_set_t shadow;
  bt_set_t staging;
  bt_set_t preset[PRESETS];
  bt_set_t shadow_start;            // banks as they were when the cycle began
  bt_set_t staging_start;
  int      owner_reg;
  int      owner_eff;
  int      pend[5];                 // pending request per source
  int      req[5];                  // requests of this cycle
  int      publish_req;
  int      publish_index;           // COEF_CMD.INDEX of the publish
  int      preset_sel;              // PRESET_SEL.INDEX
  int      seq_index;               // preset of a sequencer load this cycle
  int      seq_hold;                // bank hold of this cycle
  int      adapt_enable;            // level in this cycle
  int      last_src;
  int      commit_count;
  int      took_last;               // a commit took effect at the last edge
  int64_t  last_commit_req;

  // settings and coefficient set per vector, index (vector & 3)
  bt_cfg_t cfg_ring[4];
  bt_set_t set_ring[4];

  // data path
  bt_vec_t *vec;                    // VEC_RING entries
  uint32_t prbs_hist;               // last 31 received bits, bit 0 newest
  uint32_t prbs_ref;                // reference state, bit 0 newest
  int      prbs_locked;
  int      prbs_clean;

  // loss of signal
  int      los;                     // as STATUS shows it this cycle
  int      los_decided;             // after the last window ended
  int      los_line[LINE_RING];     // STATUS.LOS per cycle, index cycle
  int64_t  los_sum;
  int      los_count;
  bt_cfg_t los_window;              // settings of the open window
  int      los_low_run;
  int      los_high_run;

  // counters and status, cycle domain
  uint32_t prbs_errors;
  uint32_t prbs_beats;
  int      prbs_lock_reg;
  uint32_t out_drops;
  uint32_t mlse_merges;
  uint32_t mlse_vectors;

  // checker results on their way to STATUS and the counters, index cycle
  int      lock_line_valid[LINE_RING];
  int      lock_line[LINE_RING];
  int      count_line_valid[LINE_RING];
  uint32_t count_line_errors[LINE_RING];

  // output stream
  bt_beat_t fifo[FIFO_BEATS];
  int      fifo_head;
  int      fifo_count;
  int      writing;                 // writing active in this cycle
  int      writing_prev;
  int      gap_pending;

  // MLSE enable, sequencer path request (-1 when disabled) and rounded level
  // table per cycle, index cycle
  int      enable_hist[HIST_RING];
  int      path_hist[HIST_RING];
  int16_t  table_hist[HIST_RING][BT_LEVEL_ENTRIES_MAX];

  // level estimator
  int      level_e[BT_LEVEL_ENTRIES_MAX];
  int      level_position;
  int      level_init_req;          // INIT in this cycle
  int      level_init_armed;        // loads at the edge ending this cycle
  int      level_init_next[BT_LEVEL_ENTRIES_MAX];
  int      level_init_values[BT_LEVEL_ENTRIES_MAX];
  struct {
    int      valid;
    int      index;
    uint32_t data;
    uint32_t strb;
  } level_wr;
  struct {
    int      valid;
    int      index;
    int      y;
    int      step;
  } level_stage;

  // readable images
  bt_img_t img[IMG_RING];

  bt_loops_t loop;

  // TI-ADC calibration and monitor, private to their files
  struct bt_tical   *tical;
  struct bt_monitor *monitor;
};

// -----------------------------------------------------------------------------
// Shared helpers
// -----------------------------------------------------------------------------
#ifdef __cplusplus
extern "C" {
#endif

int      bt_sext(uint32_t value, int bits);
void     bt_set_identity(bt_set_t *s);
void     bt_regs_reset(dm_bt_t *m);
void     bt_regs_snapshot(const dm_bt_t *m, bt_cfg_t *cfg);
uint32_t bt_img_read(const bt_img_t *img, uint32_t addr, int preset_sel, int *volatile_reg);
int      bt_valid_at(const dm_bt_t *m, int64_t v, int d);

const bt_vec_t *bt_point(const dm_bt_t *m, int d);
const bt_vec_t *bt_vector(const dm_bt_t *m, int64_t v);
void     bt_shadow_write(dm_bt_t *m, int index, int data);

void     bt_level_reset(dm_bt_t *m);
void     bt_level_table(const dm_bt_t *m, int16_t *table);
void     bt_level_host_write(dm_bt_t *m, int index, uint32_t wdata, uint32_t strb);
void     bt_level_init_request(dm_bt_t *m);
void     bt_level_edge(dm_bt_t *m, const bt_vec_t *late);
void     bt_level_init_from(dm_bt_t *m, int scale, int alpha, int beta);
int      bt_level_register(const dm_bt_t *m, uint32_t addr);

void     bt_loops_create(dm_bt_t *m);
void     bt_loops_regs_reset(dm_bt_t *m);
void     bt_loops_begin(dm_bt_t *m);
void     bt_loops_sample(dm_bt_t *m);
void     bt_loops_edge(dm_bt_t *m);
void     bt_loops_after(dm_bt_t *m);
void     bt_loops_image(const dm_bt_t *m, bt_img_t *im);
uint32_t bt_loops_read(const dm_bt_t *m, uint32_t addr);
int      bt_loops_write(dm_bt_t *m, uint32_t addr, uint32_t wdata, uint32_t strb);

void     bt_tical_create(dm_bt_t *m);
void     bt_tical_free(dm_bt_t *m);
void     bt_tical_begin(dm_bt_t *m);
void     bt_tical_edge(dm_bt_t *m);
void     bt_tical_after(dm_bt_t *m, bt_cfg_t *cfg);
int      bt_tical_apb(dm_bt_t *m, int write, uint32_t addr, uint32_t wdata, uint32_t strb,
                      uint32_t *rdata, uint32_t *rmask, int *err);
int      bt_tical_read_ok(const dm_bt_t *m, uint32_t addr, uint32_t seen, int *ok);

void     bt_monitor_create(dm_bt_t *m);
void     bt_monitor_restart(dm_bt_t *m);
void     bt_monitor_free(dm_bt_t *m);
void     bt_monitor_begin(dm_bt_t *m);
void     bt_monitor_edge(dm_bt_t *m);
void     bt_monitor_after(dm_bt_t *m);
int      bt_monitor_apb(dm_bt_t *m, int write, uint32_t addr, uint32_t wdata, uint32_t strb,
                        uint32_t *rdata, uint32_t *rmask, int *err);
int      bt_monitor_read_ok(const dm_bt_t *m, uint32_t addr, uint32_t seen, int *ok);

static inline int bt_field(uint32_t word, int lsb, uint32_t mask) {
  return (int)((word & mask) >> lsb);
}

#ifdef __cplusplus
}
#endif

#endif
