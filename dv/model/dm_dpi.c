// =============================================================================
// dm_dpi.c : DPI-C glue for the lane testbench
// =============================================================================
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "dm_bt.h"
#include "dm_bt_int.h"
#include "dm_bt_mlse8.h"
#include "dm_chan.h"
#include "dm_dpi.h"
#include "dm_presets.h"

// -----------------------------------------------------------------------------
// Bit vector helpers
// -----------------------------------------------------------------------------
static unsigned vec_get(const svBitVecVal *v, int lsb, int width) {
  unsigned value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= ((v[bit >> 5] >> (bit & 31)) & 1u) << i;
  }
  return value;
}

static void vec_put(svBitVecVal *v, int lsb, int width, unsigned value) {
  for (int i = 0; i < width; i++) {
    int      bit  = lsb + i;
    uint32_t mask = 1u << (bit & 31);
    if ((value >> i) & 1u) v[bit >> 5] |= mask;
    else v[bit >> 5] &= ~mask;
  }
}

static int sign_extend(unsigned value, int width) {
  unsigned sign = 1u << (width - 1);
  return (int)((value ^ sign) - sign);
}

// -----------------------------------------------------------------------------
// Seeded random numbers
// -----------------------------------------------------------------------------
static uint64_t rand_state[4];

static uint64_t rand_split(uint64_t *x) {
  uint64_t z = (*x += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static uint64_t rand_rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

void tb_rand_seed(unsigned seed) {
  uint64_t x = ((uint64_t)seed << 32) ^ 0x3c6ef372fe94f82bull;
  for (int i = 0; i < 4; i++) rand_state[i] = rand_split(&x);
}

unsigned tb_rand_u32(void) {
  uint64_t *s      = rand_state;
  uint64_t  result = rand_rotl(s[1] * 5, 7) * 9;
  uint64_t  t      = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rand_rotl(s[3], 45);
  return (unsigned)(result >> 32);
}

// Uniform in lo..hi, both included
int tb_rand_range(int lo, int hi) {
  if (hi <= lo) return lo;
  uint64_t span = (uint64_t)((int64_t)hi - lo) + 1;
  return (int)(lo + (int64_t)(((uint64_t)tb_rand_u32() * span) >> 32));
}

// True with probability percent / 100
int tb_rand_chance(int percent) { return tb_rand_range(0, 99) < percent; }

// -----------------------------------------------------------------------------
// Channel model
// -----------------------------------------------------------------------------
static dm_chan_t *chan;
static int        chan_lanes;
static int        chan_coef[DM_CHAN_TAPS];
static int        chan_scale;

int tb_chan_open(int profile, unsigned seed, int lanes) {
  dm_chan_free(chan);
  chan       = dm_chan_create(profile, seed, lanes);
  chan_lanes = lanes;
  return chan ? 0 : -1;
}

const char *tb_chan_name(int profile) { return dm_chan_profile_name(profile); }

double tb_chan_snr_ber1e4(int profile) { return dm_chan_profile_snr_ber1e4(profile); }

void tb_chan_set_snr(double snr_db) { dm_chan_set_snr_db(chan, snr_db); }
void tb_chan_set_los(int on) { dm_chan_set_los(chan, on); }
void tb_chan_set_precoder(int on) { dm_chan_set_precoder(chan, on); }
void tb_chan_set_burst(int64_t start, int length) { dm_chan_set_burst(chan, start, length); }
void tb_chan_set_saturate(int slice, int mode) { dm_chan_set_slice_saturate(chan, slice, mode); }
void tb_chan_set_early(int slice, int early) { dm_chan_set_slice_latency(chan, slice, early); }
void tb_chan_set_slice_offset(int slice, double lsb) { dm_chan_set_slice_offset(chan, slice, lsb); }
void tb_chan_set_slice_gain(int slice, double gain) { dm_chan_set_slice_gain(chan, slice, gain); }
void tb_chan_set_slice_skew(int slice, double ui) { dm_chan_set_slice_skew(chan, slice, ui); }

// Slice mismatch within the spreads of the calibration datasheet
void tb_chan_draw_mismatch(unsigned seed) { dm_chan_draw_mismatch(chan, seed, 3.0, 0.04, 0.02); }

double tb_chan_slice_offset(int slice) { return dm_chan_slice_offset(chan, slice); }
double tb_chan_slice_gain(int slice) { return dm_chan_slice_gain(chan, slice); }
double tb_chan_slice_skew(int slice) { return dm_chan_slice_skew(chan, slice); }

// One lane cycle at the commanded phase and trims
void tb_chan_step(int pi_code, const svBitVecVal *skew_trim, svBitVecVal *samples) {
  int    trim[DM_CHAN_SLICES];
  int8_t value[224];
  for (int s = 0; s < DM_CHAN_SLICES; s++) trim[s] = sign_extend(vec_get(skew_trim, 6 * s, 6), 6);
  dm_chan_step(chan, pi_code, trim, value);
  for (int p = 0; p < chan_lanes; p++) vec_put(samples, 8 * p, 8, (uint8_t)value[p]);
}

dm_chan_t *dm_dpi_chan(void) { return chan; }

int64_t tb_chan_vectors(void) { return dm_chan_vector_count(chan); }
int64_t tb_chan_symbol_offset(void) { return dm_chan_symbol_offset(chan); }

int tb_chan_design(int cursor) { return dm_chan_design_ffe(chan, cursor, chan_coef, &chan_scale); }
int tb_chan_design_coef(int tap) { return chan_coef[tap & (DM_CHAN_TAPS - 1)]; }
int tb_chan_design_scale(void) { return chan_scale; }

// Full-response design at a level scale chosen by the caller. Returns 1 when
// a coefficient saturated.
int tb_chan_design_scaled(int cursor, int scale) {
  int status = dm_chan_design_ffe_scaled(chan, cursor, scale, chan_coef);
  if (status >= 0) chan_scale = scale;
  return status;
}

// Design for the target 1 + alpha D. The coefficients and scale read back
// as above, and the level table by tb_chan_design_entry.
static double chan_table[16];

int tb_chan_design_target(int cursor, double alpha) {
  return dm_chan_design_target(chan, cursor, alpha, chan_coef, &chan_scale, chan_table);
}

// Level table entry in 1/64 y LSB, rounded and saturated to 16 bits
int tb_chan_design_entry(int index) {
  double entry = floor(64.0 * chan_table[index & 15] + 0.5);
  if (entry > 32767.0) entry = 32767.0;
  if (entry < -32768.0) entry = -32768.0;
  return (int)entry;
}

// Bit errors of one decoded vector against the source bits, with symbol n of
// the vector taken as transmitted symbol first + n. Returns -1 when a symbol
// is outside the history.
int tb_chan_bit_errors(int64_t first, const svBitVecVal *data) {
  int errors = 0;
  for (int p = 0; p < chan_lanes; p++) {
    int sent = dm_chan_tx_bits(chan, first + p);
    if (sent < 0) return -1;
    unsigned seen = vec_get(data, 2 * p, 2);
    errors += ((seen ^ (unsigned)sent) & 1u) + (((seen ^ (unsigned)sent) >> 1) & 1u);
  }
  return errors;
}

// -----------------------------------------------------------------------------
// Bit-true lane model
// -----------------------------------------------------------------------------
static dm_bt_t *model;
static int      model_lanes;
static int      model_states = 4;

int tb_bt_open(int lanes) {
  dm_bt_free(model);
  model       = dm_bt_create(lanes);
  model_lanes = lanes;
  if (model) dm_bt_set_states(model, model_states);
  return model ? 0 : -1;
}

// MLSE_STATES of the lane under test. The value is kept for every model that
// tb_bt_open creates, and applied at once to an open model that has not yet
// run a cycle. A model that has run keeps its states, and tb_bt_begin stops
// the simulation if it is driven after a change.
void dm_dpi_set_states(int states) {
  if (states != 4 && states != 8) {
    fprintf(stderr, "dm_dpi_set_states: MLSE_STATES %d is not 4 or 8\n", states);
    abort();
  }
  model_states = states;
  if (model && dm_bt_cycle(model) < 0) dm_bt_set_states(model, states);
}

int tb_bt_states(void) { return model ? dm_bt_states(model) : model_states; }

dm_bt_t *dm_dpi_model(void) { return model; }

void tb_bt_set_options(int options) { dm_bt_set_options(model, (uint32_t)options); }

void tb_bt_begin(int rst_n, int presetn) {
  if (dm_bt_states(model) != model_states) {
    fprintf(stderr, "tb_bt_begin: the model runs with %d states, the lane is built with %d\n",
            dm_bt_states(model), model_states);
    abort();
  }
  dm_bt_begin(model, rst_n, presetn);
}

int tb_bt_apb(int write, int addr, unsigned wdata, int strb, unsigned *prdata,
              unsigned *prdata_mask, int *pslverr, int *pslverr_known) {
  uint32_t data = 0;
  uint32_t mask = 0;
  int      err  = 0;
  int      known = 0;
  int      ready = dm_bt_apb(model, write, (uint32_t)addr & 0xfffu, wdata, (uint32_t)strb & 0xfu,
                             &data, &mask, &err, &known);
  *prdata        = data;
  *prdata_mask   = mask;
  *pslverr       = err;
  *pslverr_known = known;
  return ready;
}

int tb_bt_read_ok(int addr, unsigned seen) {
  return dm_bt_read_ok(model, (uint32_t)addr & 0xfffu, seen);
}

void tb_bt_sample(const svBitVecVal *adc) {
  int8_t value[DM_BT_LANES_MAX];
  for (int p = 0; p < model_lanes; p++) value[p] = (int8_t)vec_get(adc, 8 * p, 8);
  dm_bt_sample(model, value);
}

void tb_bt_end(int tready) { dm_bt_end(model, tready); }

int64_t tb_bt_cycle(void) { return dm_bt_cycle(model); }

// Register outputs and the stream port of the current cycle
int tb_bt_ports(svBitVecVal *pi_code, svBitVecVal *skew_trim, int *irq, int *irq_known,
                int64_t *vector, int *status, svBitVecVal *tdata, svBitVecVal *tuser) {
  uint32_t data[DM_BT_TDATA_WORDS];
  uint32_t user[DM_BT_TUSER_WORDS];
  int      known = 0;

  vec_put(pi_code, 0, 7, (unsigned)dm_bt_pi_code(model));
  for (int s = 0; s < DM_BT_SLICES; s++)
    vec_put(skew_trim, 6 * s, 6, (unsigned)dm_bt_skew_trim(model, s));
  *irq       = dm_bt_irq(model, &known);
  *irq_known = known;

  memset(data, 0, sizeof(data));
  memset(user, 0, sizeof(user));
  *vector   = -1;
  *status   = 0;
  int valid = dm_bt_port(model, vector, status, data, user);
  for (int i = 0; i < (2 * model_lanes + 31) / 32; i++) tdata[i] = data[i];
  for (int i = 0; i < (model_lanes + 3 + 31) / 32; i++) tuser[i] = user[i];
  return valid;
}

static void put_y(svBitVecVal *out, const int16_t *y) {
  for (int p = 0; p < model_lanes; p++) vec_put(out, 10 * p, 10, (uint16_t)y[p]);
}

static void put_decisions(svBitVecVal *sym_out, svBitVecVal *rel_out, const uint8_t *sym,
                          const uint8_t *rel) {
  for (int p = 0; p < model_lanes; p++) {
    vec_put(sym_out, 2 * p, 2, sym[p]);
    vec_put(rel_out, p, 1, rel[p]);
  }
}

int tb_bt_ffe(int64_t *vector, svBitVecVal *y_out) {
  int16_t y[DM_BT_LANES_MAX];
  *vector = -1;
  if (!dm_bt_ffe_out(model, vector, y)) return 0;
  put_y(y_out, y);
  return 1;
}

int tb_bt_early(int64_t *vector, svBitVecVal *y_out, svBitVecVal *sym_out, svBitVecVal *rel_out) {
  int16_t y[DM_BT_LANES_MAX];
  uint8_t sym[DM_BT_LANES_MAX];
  uint8_t rel[DM_BT_LANES_MAX];
  *vector = -1;
  if (!dm_bt_early_tap(model, vector, y, sym, rel)) return 0;
  put_y(y_out, y);
  put_decisions(sym_out, rel_out, sym, rel);
  return 1;
}

int tb_bt_late(int64_t *vector, int *mlse, svBitVecVal *y_out, svBitVecVal *sym_out,
               svBitVecVal *rel_out) {
  int16_t y[DM_BT_LANES_MAX];
  uint8_t sym[DM_BT_LANES_MAX];
  uint8_t rel[DM_BT_LANES_MAX];
  *vector = -1;
  *mlse   = 0;
  if (!dm_bt_late_tap(model, vector, y, sym, rel, mlse)) return 0;
  put_y(y_out, y);
  put_decisions(sym_out, rel_out, sym, rel);
  return 1;
}

int tb_bt_mlse(int64_t *vector, svBitVecVal *sym_out, svBitVecVal *rel_out) {
  uint8_t sym[DM_BT_LANES_MAX];
  uint8_t rel[DM_BT_LANES_MAX];
  *vector = -1;
  if (!dm_bt_mlse_out(model, vector, sym, rel)) return 0;
  put_decisions(sym_out, rel_out, sym, rel);
  return 1;
}

// Status for reports and directed checks
int      tb_bt_occupancy(void) { return dm_bt_occupancy(model); }
int      tb_bt_out_active(void) { return dm_bt_out_active(model); }
unsigned tb_bt_out_drops(void) { return dm_bt_out_drops(model); }
int      tb_bt_los(void) { return dm_bt_los(model); }
int      tb_bt_prbs_locked(void) { return dm_bt_prbs_locked(model); }
unsigned tb_bt_prbs_errors(void) { return dm_bt_prbs_errors(model); }
unsigned tb_bt_prbs_beats(void) { return dm_bt_prbs_beats(model); }
int      tb_bt_owner(void) { return dm_bt_owner(model); }
int      tb_bt_pending(void) { return dm_bt_pending(model); }
int      tb_bt_last_source(void) { return dm_bt_last_source(model); }
int      tb_bt_commit_count(void) { return dm_bt_commit_count(model); }
unsigned tb_bt_mlse_merges(void) { return dm_bt_mlse_merges(model); }
unsigned tb_bt_mlse_vectors(void) { return dm_bt_mlse_vectors(model); }
int      tb_bt_level_entry(int index) { return dm_bt_level_entry(model, index); }
int      tb_bt_level_entries(void) { return dm_bt_level_entries(model); }

int tb_bt_active_cursor(void) {
  int16_t coef[DM_BT_TAPS];
  return dm_bt_bank(model, 0, coef);
}

int tb_bt_active_coef(int tap) {
  int16_t coef[DM_BT_TAPS];
  dm_bt_bank(model, 0, coef);
  return coef[tap & (DM_BT_TAPS - 1)];
}

int tb_bt_active_tap(int tap) { return tb_bt_active_coef(tap); }

// Loops
int tb_bt_seq_state(void) { return dm_bt_seq_state(model); }
int tb_bt_seq_cause(void) { return dm_bt_seq_cause(model); }
int tb_bt_seq_bin(void) { return dm_bt_seq_bin(model); }
int tb_bt_seq_relocks(void) { return (int)dm_bt_seq_relocks(model); }
int tb_bt_seq_lock_time(void) { return (int)dm_bt_seq_lock_time(model); }
int tb_bt_seq_lock_count(void) { return dm_bt_seq_lock_count(model); }
int tb_bt_cdr_phase(void) { return dm_bt_cdr_phase(model); }
int tb_bt_cdr_freq(void) { return dm_bt_cdr_freq(model); }
int tb_bt_target_scale(void) { return dm_bt_target_scale(model); }
int tb_bt_target_alpha(void) { return dm_bt_target_alpha(model); }
int tb_bt_target_beta(void) { return dm_bt_target_beta(model); }
int tb_bt_adapt_updates(void) { return (int)dm_bt_adapt_updates(model); }

// TI-ADC calibration ports and status, monitor counters, SNR and histogram
int      tb_bt_cal_offset(int slice) { return dm_bt_cal_offset(model, slice); }
int      tb_bt_cal_gain(int slice) { return dm_bt_cal_gain(model, slice); }
int      tb_bt_cal_trim(int slice) { return dm_bt_cal_trim(model, slice); }
int      tb_bt_cal_saturated(int slice) { return dm_bt_cal_saturated(model, slice); }
int      tb_bt_cal_level(void) { return dm_bt_cal_level(model); }
unsigned tb_bt_cal_updates(void) { return dm_bt_cal_updates(model); }
int      tb_bt_cal_period(void) { return dm_bt_cal_period(model); }
unsigned tb_bt_mon_counter(int index) { return dm_bt_mon_counter(model, index); }
int      tb_bt_mon_snr_db(void) { return dm_bt_mon_snr_db(model); }
unsigned tb_bt_mon_hist(int bin) { return dm_bt_mon_hist(model, bin); }
int      tb_bt_mon_hist_state(void) { return dm_bt_mon_hist_state(model); }

// -----------------------------------------------------------------------------
// Register header
// -----------------------------------------------------------------------------
// The table takes every address, mask and reset value from the C header, so
// a renamed or moved register breaks this build. The access types are not in
// the header and follow the register map of the datasheet.
enum { ACC_RW, ACC_RO, ACC_WO, ACC_W1C };

// CAL_VALUE carries the trim sign-extended through bits 15:14
#define CAL_VALUE_BITS  (DM_CAL_SLICE_OFFSET_MASK | 0x0000FF00u | DM_CAL_SLICE_GAIN_MASK)
#define MON_CMD_BITS    (DM_MON_CMD_SNAPSHOT | DM_MON_CMD_CLEAR | DM_MON_CMD_HIST_START)

typedef struct {
  const char *name;
  unsigned    addr;
  int         entries;
  int         access;
  unsigned    mask;        // bits that hold state or read back
  unsigned    reset;       // entry 0
  unsigned    reset_rest;  // entries 1 and up
  int         sign_bits;   // readback sign-extended from this width
} reg_entry_t;

static const reg_entry_t regs[] = {
  {"ID",             DM_ID,               1,         ACC_RO,  0xFFFFFFFFu, DM_ID_VALUE,             0, 0},
  {"CTRL",           DM_CTRL,             1,         ACC_RW,  DM_CTRL_MASK, DM_CTRL_RESET,          0, 0},
  {"DP_CTRL",        DM_DP_CTRL,          1,         ACC_RW,  DM_DP_CTRL_MASK, DM_DP_CTRL_RESET,    0, 0},
  {"UPDATE",         DM_UPDATE,           1,         ACC_WO,  DM_UPDATE_APPLY, 0,                   0, 0},
  {"STATUS",         DM_STATUS,           1,         ACC_RO,  0x000001FFu, DM_STATUS_RESET,         0, 0},
  {"IRQ_STATUS",     DM_IRQ_STATUS,       1,         ACC_W1C, DM_IRQ_MASK, DM_IRQ_STATUS_RESET,     0, 0},
  {"IRQ_ENABLE",     DM_IRQ_ENABLE,       1,         ACC_RW,  DM_IRQ_MASK, DM_IRQ_ENABLE_RESET,     0, 0},
  {"LOS_THRESH",     DM_LOS_THRESH,       1,         ACC_RW,
   DM_LOS_THRESH_LOW_MASK | DM_LOS_THRESH_HIGH_MASK, DM_LOS_THRESH_RESET, 0, 0},
  {"LOS_TIME",       DM_LOS_TIME,         1,         ACC_RW,
   DM_LOS_TIME_WIN_LOG2_MASK | DM_LOS_TIME_ASSERT_COUNT_MASK | DM_LOS_TIME_RELEASE_COUNT_MASK,
   DM_LOS_TIME_RESET, 0, 0},
  {"SLICER_THR_LO",  DM_SLICER_THR_LO,    1,         ACC_RW,  DM_SLICER_THR_MASK, DM_SLICER_THR_LO_RESET, 0,
   DM_SLICER_THR_BITS},
  {"SLICER_THR_MID", DM_SLICER_THR_MID,   1,         ACC_RW,  DM_SLICER_THR_MASK, DM_SLICER_THR_MID_RESET, 0,
   DM_SLICER_THR_BITS},
  {"SLICER_THR_HI",  DM_SLICER_THR_HI,    1,         ACC_RW,  DM_SLICER_THR_MASK, DM_SLICER_THR_HI_RESET, 0,
   DM_SLICER_THR_BITS},
  {"SLICER_CFG",     DM_SLICER_CFG,       1,         ACC_RW,
   DM_SLICER_CFG_SCALE_MASK | DM_SLICER_CFG_MARGIN_MASK | DM_SLICER_CFG_FOLLOW, DM_SLICER_CFG_RESET, 0, 0},
  {"PRBS_CFG",       DM_PRBS_CFG,         1,         ACC_RW,  DM_PRBS_CFG_BURST_MASK, DM_PRBS_CFG_RESET, 0, 0},
  {"PRBS_ERRORS",    DM_PRBS_ERRORS,      1,         ACC_RO,  0xFFFFFFFFu, DM_PRBS_ERRORS_RESET,    0, 0},
  {"PRBS_BEATS",     DM_PRBS_BEATS,       1,         ACC_RO,  0xFFFFFFFFu, DM_PRBS_BEATS_RESET,     0, 0},
  {"PRBS_CTRL",      DM_PRBS_CTRL,        1,         ACC_WO,  DM_PRBS_CTRL_CLEAR, 0,                0, 0},
  {"OUT_STATUS",     DM_OUT_STATUS,       1,         ACC_RO,  DM_OUT_STATUS_OCCUPANCY_MASK, DM_OUT_STATUS_RESET, 0, 0},
  {"OUT_DROPS",      DM_OUT_DROPS,        1,         ACC_RO,  0xFFFFFFFFu, DM_OUT_DROPS_RESET,      0, 0},
  {"OUT_CTRL",       DM_OUT_CTRL,         1,         ACC_WO,  DM_OUT_CTRL_CLEAR, 0,                 0, 0},
  {"PI_MANUAL",      DM_PI_MANUAL,        1,         ACC_RW,  DM_PI_MANUAL_CODE_MASK, DM_PI_MANUAL_RESET, 0, 0},
  {"COEF_CMD",       DM_COEF_CMD,         1,         ACC_WO,
   DM_COEF_CMD_COMMIT | DM_COEF_CMD_PUBLISH | DM_COEF_CMD_INDEX_MASK, 0, 0, 0},
  {"COEF_STATUS",    DM_COEF_STATUS,      1,         ACC_RO,
   DM_COEF_STATUS_PENDING | DM_COEF_STATUS_LAST_SOURCE_MASK | DM_COEF_STATUS_COUNT_MASK, DM_COEF_STATUS_RESET, 0, 0},
  {"SHADOW_CURSOR",  DM_SHADOW_CURSOR,    1,         ACC_RW,  DM_CURSOR_MASK, DM_CURSOR_RESET,      0, 0},
  {"STAGING_CURSOR", DM_STAGING_CURSOR,   1,         ACC_RW,  DM_CURSOR_MASK, DM_CURSOR_RESET,      0, 0},
  {"ACTIVE_CURSOR",  DM_ACTIVE_CURSOR,    1,         ACC_RO,  DM_CURSOR_MASK, DM_CURSOR_RESET,      0, 0},
  {"PRESET_CURSOR",  DM_PRESET_CURSOR,    1,         ACC_RO,  DM_CURSOR_MASK, DM_CURSOR_RESET,      0, 0},
  {"PRESET_SEL",     DM_PRESET_SEL,       1,         ACC_RW,  DM_PRESET_SEL_MASK, DM_PRESET_SEL_RESET, 0, 0},
  {"INGRESS_SLICE",  DM_INGRESS_SLICE(0), DM_SLICES, ACC_RW,  DM_INGRESS_SLICE_MASK, DM_INGRESS_SLICE_RESET,
   DM_INGRESS_SLICE_RESET, 0},
  {"SKEW_TRIM",      DM_SKEW_TRIM(0),     DM_SLICES, ACC_RW,  DM_SKEW_TRIM_MASK, DM_SKEW_TRIM_RESET,
   DM_SKEW_TRIM_RESET, 0},
  {"SHADOW_COEF",    DM_SHADOW_COEF(0),   DM_TAPS,   ACC_RW,  DM_COEF_MASK, DM_COEF0_RESET, DM_COEF_RESET,
   DM_COEF_BITS},
  {"STAGING_COEF",   DM_STAGING_COEF(0),  DM_TAPS,   ACC_RW,  DM_COEF_MASK, DM_COEF0_RESET, DM_COEF_RESET,
   DM_COEF_BITS},
  {"ACTIVE_COEF",    DM_ACTIVE_COEF(0),   DM_TAPS,   ACC_RO,  DM_COEF_MASK, DM_COEF0_RESET, DM_COEF_RESET,
   DM_COEF_BITS},
  {"PRESET_COEF",    DM_PRESET_COEF(0),   DM_TAPS,   ACC_RO,  DM_COEF_MASK, DM_COEF0_RESET, DM_COEF_RESET,
   DM_COEF_BITS},
  {"MLSE_CTRL",      DM_MLSE_CTRL,        1,         ACC_RW,  DM_MLSE_CTRL_MASK, DM_MLSE_CTRL_RESET, 0, 0},
  {"MLSE_CFG",       DM_MLSE_CFG,         1,         ACC_RW,  DM_MLSE_CFG_MASK, DM_MLSE_CFG_RESET,   0, 0},
  {"MLSE_MERGES",    DM_MLSE_MERGES,      1,         ACC_RO,  0xFFFFFFFFu, DM_MLSE_MERGES_RESET,    0, 0},
  {"MLSE_VECTORS",   DM_MLSE_VECTORS,     1,         ACC_RO,  0xFFFFFFFFu, DM_MLSE_VECTORS_RESET,   0, 0},
  {"MLSE_CMD",       DM_MLSE_CMD,         1,         ACC_WO,  DM_MLSE_CMD_CLEAR, 0,                 0, 0},
  {"LEVEL_CTRL",     DM_LEVEL_CTRL,       1,         ACC_RW,  DM_LEVEL_CTRL_MASK, DM_LEVEL_CTRL_RESET, 0, 0},
  {"LEVEL_INIT",     DM_LEVEL_INIT,       1,         ACC_RW,  DM_LEVEL_INIT_MASK, DM_LEVEL_INIT_RESET, 0, 0},
  {"LEVEL_CMD",      DM_LEVEL_CMD,        1,         ACC_WO,  DM_LEVEL_CMD_INIT, 0,                 0, 0},
  {"LEVEL_TABLE",    DM_LEVEL_TABLE(0),   DM_LEVEL_ENTRIES, ACC_RW, DM_LEVEL_TABLE_MASK, DM_LEVEL_TABLE_RESET(0),
   DM_LEVEL_TABLE_RESET(1), DM_LEVEL_TABLE_BITS},
  {"CDR_CTRL",       DM_CDR_CTRL,         1,         ACC_RW,  DM_CDR_CTRL_MASK, DM_CDR_CTRL_RESET,   0, 0},
  {"CDR_GAIN",       DM_CDR_GAIN,         1,         ACC_RW,  DM_CDR_GAIN_MASK, DM_CDR_GAIN_RESET,   0, 0},
  {"CDR_OFFSET",     DM_CDR_OFFSET,       1,         ACC_RW,  DM_CDR_OFFSET_MASK, DM_CDR_OFFSET_RESET, 0, 0},
  {"CDR_FREQ",       DM_CDR_FREQ,         1,         ACC_RO,  DM_CDR_FREQ_MASK, DM_CDR_FREQ_RESET,   0, 0},
  {"CDR_PHASE",      DM_CDR_PHASE,        1,         ACC_RO,  DM_CDR_PHASE_MASK, DM_CDR_PHASE_RESET, 0, 0},
  {"ADAPT_CTRL",     DM_ADAPT_CTRL,       1,         ACC_RW,  DM_ADAPT_CTRL_MASK, DM_ADAPT_CTRL_RESET, 0, 0},
  {"ADAPT_INIT",     DM_ADAPT_INIT,       1,         ACC_RW,  DM_ADAPT_INIT_MASK, DM_ADAPT_INIT_RESET, 0, 0},
  {"ADAPT_TARGET",   DM_ADAPT_TARGET,     1,         ACC_RO,  BT_ADAPT_TARGET_MASK, DM_ADAPT_TARGET_RESET, 0, 0},
  {"ADAPT_UPDATES",  DM_ADAPT_UPDATES,    1,         ACC_RO,  0xFFFFFFFFu, DM_ADAPT_UPDATES_RESET,  0, 0},
  {"SEQ_CTRL",       DM_SEQ_CTRL,         1,         ACC_RW,  DM_SEQ_CTRL_MASK, DM_SEQ_CTRL_RESET,   0, 0},
  {"SEQ_LOCK",       DM_SEQ_LOCK,         1,         ACC_RW,  BT_SEQ_LOCK_MASK, DM_SEQ_LOCK_RESET,   0, 0},
  {"SEQ_FREQ",       DM_SEQ_FREQ,         1,         ACC_RW,  BT_SEQ_FREQ_MASK, DM_SEQ_FREQ_RESET,   0, 0},
  {"SEQ_TIME",       DM_SEQ_TIME,         1,         ACC_RW,  BT_SEQ_TIME_MASK, DM_SEQ_TIME_RESET,   0, 0},
  {"SEQ_LIMIT",      DM_SEQ_LIMIT,        1,         ACC_RW,  DM_SEQ_LIMIT_MASK, DM_SEQ_LIMIT_RESET, 0, 0},
  {"SEQ_STATUS",     DM_SEQ_STATUS,       1,         ACC_RO,  BT_SEQ_STATUS_MASK, DM_SEQ_STATUS_RESET, 0, 0},
  {"SEQ_RELOCKS",    DM_SEQ_RELOCKS,      1,         ACC_RO,  0xFFFFFFFFu, DM_SEQ_RELOCKS_RESET,    0, 0},
  {"SEQ_CMD",        DM_SEQ_CMD,          1,         ACC_WO,  DM_SEQ_CMD_RELOCK, 0,                 0, 0},
  {"SEQ_LOCK_TIME",  DM_SEQ_LOCK_TIME,    1,         ACC_RO,  0xFFFFFFFFu, DM_SEQ_LOCK_TIME_RESET,  0, 0},
  {"SEQ_RANK",       DM_SEQ_RANK,         1,         ACC_RW,  DM_SEQ_RANK_MASK, DM_SEQ_RANK_RESET,   0, 0},
  {"SEQ_EARLY",      DM_SEQ_EARLY,        1,         ACC_RW,  DM_SEQ_EARLY_MASK, DM_SEQ_EARLY_RESET, 0, 0},
  {"SEQ_SCORE01",    DM_SEQ_SCORE01,      1,         ACC_RO,  0xFFFFFFFFu, DM_SEQ_SCORE01_RESET,    0, 0},
  {"SEQ_SCORE23",    DM_SEQ_SCORE23,      1,         ACC_RO,  0xFFFFFFFFu, DM_SEQ_SCORE23_RESET,    0, 0},
  {"CAL_CTRL",       DM_CAL_CTRL,         1,         ACC_RW,  DM_CAL_CTRL_MASK, DM_CAL_CTRL_RESET,   0, 0},
  {"CAL_SAT",        DM_CAL_SAT,          1,         ACC_RW,  DM_CAL_SAT_MASK, DM_CAL_SAT_RESET,     0, 0},
  {"CAL_STATUS",     DM_CAL_STATUS,       1,         ACC_RO,  DM_CAL_STATUS_LEVEL_MASK, DM_CAL_STATUS_RESET, 0, 0},
  {"CAL_SATURATED",  DM_CAL_SATURATED,    1,         ACC_RO,  0xFFFFFFFFu, DM_CAL_SATURATED_RESET, 0, 0},
  {"CAL_UPDATES",    DM_CAL_UPDATES,      1,         ACC_RO,  0xFFFFFFFFu, DM_CAL_UPDATES_RESET, 0, 0},
  {"CAL_SLICE",      DM_CAL_SLICE(0),     DM_SLICES, ACC_RW,  DM_CAL_SLICE_MASK, DM_CAL_SLICE_RESET,
   DM_CAL_SLICE_RESET, 0},
  {"CAL_VALUE",      DM_CAL_VALUE(0),     DM_SLICES, ACC_RO,  CAL_VALUE_BITS, DM_CAL_VALUE_RESET,
   DM_CAL_VALUE_RESET, 0},
  {"MON_CMD",        DM_MON_CMD,          1,         ACC_WO,  MON_CMD_BITS, 0,                     0, 0},
  {"HIST_CFG",       DM_HIST_CFG,         1,         ACC_RW,  DM_HIST_CFG_MASK, DM_HIST_CFG_RESET,   0, 0},
  {"HIST_POS",       DM_HIST_POS,         1,         ACC_RW,  DM_HIST_POS_MASK, DM_HIST_POS_RESET,   0, 0},
  {"HIST_STATUS",    DM_HIST_STATUS,      1,         ACC_RO,  0x00000007u, DM_HIST_STATUS_RESET, 0, 0},
  {"HIST_INDEX",     DM_HIST_INDEX,       1,         ACC_RW,  DM_HIST_INDEX_BIN_MASK, DM_HIST_INDEX_RESET, 0, 0},
  {"HIST_DATA",      DM_HIST_DATA,        1,         ACC_RO,  0xFFFFFFFFu, DM_HIST_DATA_RESET, 0, 0},
  {"SNR_CFG",        DM_SNR_CFG,          1,         ACC_RW,  DM_SNR_CFG_MASK, DM_SNR_CFG_RESET,     0, 0},
  {"MON_VECTORS",    DM_MON_VECTORS,      1,         ACC_RO,  0xFFFFFFFFu, DM_MON_VECTORS_RESET, 0, 0},
  {"MON_LOW_REL",    DM_MON_LOW_REL,      1,         ACC_RO,  0xFFFFFFFFu, DM_MON_LOW_REL_RESET, 0, 0},
  {"MON_MLSE_VECTORS", DM_MON_MLSE_VECTORS, 1,       ACC_RO,  0xFFFFFFFFu, DM_MON_MLSE_VECTORS_RESET, 0, 0},
  {"MON_DISAGREE",   DM_MON_DISAGREE,     1,         ACC_RO,  0xFFFFFFFFu, DM_MON_DISAGREE_RESET, 0, 0},
  {"MON_MERGES",     DM_MON_MERGES,       1,         ACC_RO,  0xFFFFFFFFu, DM_MON_MERGES_RESET, 0, 0},
  {"MON_RELOCKS",    DM_MON_RELOCKS,      1,         ACC_RO,  0xFFFFFFFFu, DM_MON_RELOCKS_RESET, 0, 0},
  {"MON_LOS_EVENTS", DM_MON_LOS_EVENTS,   1,         ACC_RO,  0xFFFFFFFFu, DM_MON_LOS_EVENTS_RESET, 0, 0},
  {"SNR_SIGNAL_LO",  DM_SNR_SIGNAL_LO,    1,         ACC_RO,  0xFFFFFFFFu, DM_SNR_SIGNAL_LO_RESET, 0, 0},
  {"SNR_SIGNAL_HI",  DM_SNR_SIGNAL_HI,    1,         ACC_RO,  0x0000FFFFu, DM_SNR_SIGNAL_HI_RESET, 0, 0},
  {"SNR_ERROR_LO",   DM_SNR_ERROR_LO,     1,         ACC_RO,  0xFFFFFFFFu, DM_SNR_ERROR_LO_RESET, 0, 0},
  {"SNR_ERROR_HI",   DM_SNR_ERROR_HI,     1,         ACC_RO,  0x0000FFFFu, DM_SNR_ERROR_HI_RESET, 0, 0},
  {"SNR_RESULT",     DM_SNR_RESULT,       1,         ACC_RO,  0xFFFFFFFFu, DM_SNR_RESULT_RESET, 0, 0},
  {"LEVEL_WIDE",     BT_LEVEL_WIDE(0),    BT_LEVEL_WIDE_ENTRIES, ACC_RW, DM_LEVEL_TABLE_MASK,
   DM_LEVEL_TABLE_RESET(0), DM_LEVEL_TABLE_RESET(0), DM_LEVEL_TABLE_BITS},
};

#define REG_COUNT ((int)(sizeof(regs) / sizeof(regs[0])))

typedef struct {
  const char *name;
  unsigned    mask;
} field_entry_t;

static const field_entry_t fields[] = {
  {"CTRL.LANE_EN",              DM_CTRL_LANE_EN},
  {"CTRL.OUT_EN",               DM_CTRL_OUT_EN},
  {"CTRL.PRBS_EN",              DM_CTRL_PRBS_EN},
  {"CTRL.HOST_LOCK",            DM_CTRL_HOST_LOCK},
  {"CTRL.COEF_OWNER",           DM_CTRL_COEF_OWNER},
  {"DP_CTRL.PRECODE_EN",        DM_DP_CTRL_PRECODE_EN},
  {"DP_CTRL.PATH_MLSE",         DM_DP_CTRL_PATH_MLSE},
  {"DP_CTRL.THR_DERIVED",       DM_DP_CTRL_THR_DERIVED},
  {"UPDATE.APPLY",              DM_UPDATE_APPLY},
  {"STATUS.LOS",                DM_STATUS_LOS},
  {"STATUS.PRBS_LOCK",          DM_STATUS_PRBS_LOCK},
  {"STATUS.LOCKED",             DM_STATUS_LOCKED},
  {"STATUS.PATH_MLSE",          DM_STATUS_PATH_MLSE},
  {"STATUS.OWNER",              DM_STATUS_OWNER},
  {"STATUS.COMMIT_PENDING",     DM_STATUS_COMMIT_PENDING},
  {"STATUS.LANE_RESET",         DM_STATUS_LANE_RESET},
  {"STATUS.OUT_ACTIVE",         DM_STATUS_OUT_ACTIVE},
  {"STATUS.SEQ_BANK",           DM_STATUS_SEQ_BANK},
  {"IRQ.LOS_CHANGE",            DM_IRQ_LOS_CHANGE},
  {"IRQ.PRBS_CHANGE",           DM_IRQ_PRBS_CHANGE},
  {"IRQ.OUT_DROP",              DM_IRQ_OUT_DROP},
  {"IRQ.COEF_REFUSE",           DM_IRQ_COEF_REFUSE},
  {"IRQ.COMMIT_DONE",           DM_IRQ_COMMIT_DONE},
  {"IRQ.LOCK_CHANGE",           DM_IRQ_LOCK_CHANGE},
  {"LOS_THRESH.LOW",            DM_LOS_THRESH_LOW_MASK},
  {"LOS_THRESH.HIGH",           DM_LOS_THRESH_HIGH_MASK},
  {"LOS_TIME.WIN_LOG2",         DM_LOS_TIME_WIN_LOG2_MASK},
  {"LOS_TIME.ASSERT_COUNT",     DM_LOS_TIME_ASSERT_COUNT_MASK},
  {"LOS_TIME.RELEASE_COUNT",    DM_LOS_TIME_RELEASE_COUNT_MASK},
  {"SLICER_THR.THR",            DM_SLICER_THR_MASK},
  {"SLICER_CFG.SCALE",          DM_SLICER_CFG_SCALE_MASK},
  {"SLICER_CFG.MARGIN",         DM_SLICER_CFG_MARGIN_MASK},
  {"SLICER_CFG.FOLLOW",         DM_SLICER_CFG_FOLLOW},
  {"PRBS_CFG.BURST",            DM_PRBS_CFG_BURST_MASK},
  {"PRBS_CTRL.CLEAR",           DM_PRBS_CTRL_CLEAR},
  {"OUT_STATUS.OCCUPANCY",      DM_OUT_STATUS_OCCUPANCY_MASK},
  {"OUT_CTRL.CLEAR",            DM_OUT_CTRL_CLEAR},
  {"PI_MANUAL.CODE",            DM_PI_MANUAL_CODE_MASK},
  {"COEF_CMD.COMMIT",           DM_COEF_CMD_COMMIT},
  {"COEF_CMD.PUBLISH",          DM_COEF_CMD_PUBLISH},
  {"COEF_CMD.INDEX",            DM_COEF_CMD_INDEX_MASK},
  {"PRESET_SEL.INDEX",          DM_PRESET_SEL_INDEX_MASK},
  {"COEF_STATUS.PENDING",       DM_COEF_STATUS_PENDING},
  {"COEF_STATUS.LAST_SOURCE",   DM_COEF_STATUS_LAST_SOURCE_MASK},
  {"COEF_STATUS.COUNT",         DM_COEF_STATUS_COUNT_MASK},
  {"CURSOR.CURSOR",             DM_CURSOR_MASK},
  {"INGRESS_SLICE.OFFSET",      DM_INGRESS_SLICE_OFFSET_MASK},
  {"INGRESS_SLICE.GAIN",        DM_INGRESS_SLICE_GAIN_MASK},
  {"INGRESS_SLICE.ALIGN",       DM_INGRESS_SLICE_ALIGN},
  {"SKEW_TRIM.TRIM",            DM_SKEW_TRIM_MASK},
  {"COEF.COEF",                 DM_COEF_MASK},
  {"MLSE_CTRL.ENABLE",          DM_MLSE_CTRL_ENABLE},
  {"MLSE_CFG.MARGIN",           DM_MLSE_CFG_MARGIN_MASK},
  {"MLSE_CFG.SHIFT",            DM_MLSE_CFG_SHIFT_MASK},
  {"MLSE_CMD.CLEAR",            DM_MLSE_CMD_CLEAR},
  {"LEVEL_CTRL.FREEZE",         DM_LEVEL_CTRL_FREEZE},
  {"LEVEL_CTRL.STEP",           DM_LEVEL_CTRL_STEP_MASK},
  {"LEVEL_INIT.SCALE",          DM_LEVEL_INIT_SCALE_MASK},
  {"LEVEL_INIT.ALPHA",          DM_LEVEL_INIT_ALPHA_MASK},
  {"LEVEL_CMD.INIT",            DM_LEVEL_CMD_INIT},
  {"LEVEL_TABLE.ENTRY",         DM_LEVEL_TABLE_MASK},
  {"IRQ.RELOCK",                 DM_IRQ_RELOCK},
  {"CDR_CTRL.FREEZE",            DM_CDR_CTRL_FREEZE},
  {"CDR_CTRL.UPDATE_LOG2",       DM_CDR_CTRL_UPDATE_LOG2_MASK},
  {"CDR_CTRL.MAX_STEP",          DM_CDR_CTRL_MAX_STEP_MASK},
  {"CDR_GAIN.KP_ACQ",            DM_CDR_GAIN_KP_ACQ_MASK},
  {"CDR_GAIN.KI_ACQ",            DM_CDR_GAIN_KI_ACQ_MASK},
  {"CDR_GAIN.KP_TRK",            DM_CDR_GAIN_KP_TRK_MASK},
  {"CDR_GAIN.KI_TRK",            DM_CDR_GAIN_KI_TRK_MASK},
  {"CDR_OFFSET.OFFSET",          DM_CDR_OFFSET_MASK},
  {"CDR_FREQ.FREQ",              DM_CDR_FREQ_MASK},
  {"CDR_PHASE.PHASE",            DM_CDR_PHASE_MASK},
  {"ADAPT_CTRL.FREEZE",          DM_ADAPT_CTRL_FREEZE},
  {"ADAPT_CTRL.ALPHA_EN",        DM_ADAPT_CTRL_ALPHA_EN},
  {"ADAPT_CTRL.DITHER",          DM_ADAPT_CTRL_DITHER},
  {"ADAPT_CTRL.MU",              DM_ADAPT_CTRL_MU_MASK},
  {"ADAPT_CTRL.MU_TARGET",       DM_ADAPT_CTRL_MU_TARGET_MASK},
  {"ADAPT_CTRL.COMMIT_LOG2",     DM_ADAPT_CTRL_COMMIT_LOG2_MASK},
  {"ADAPT_CTRL.GEAR_MU",         DM_ADAPT_CTRL_GEAR_MU_MASK},
  {"ADAPT_CTRL.GEAR_TARGET",     DM_ADAPT_CTRL_GEAR_TARGET_MASK},
  {"ADAPT_CTRL.GEAR_TIME",       DM_ADAPT_CTRL_GEAR_TIME_MASK},
  {"ADAPT_INIT.SCALE",           DM_ADAPT_SCALE_MASK},
  {"ADAPT_INIT.ALPHA",           DM_ADAPT_ALPHA_MASK},
  {"ADAPT_TARGET.SCALE",         DM_ADAPT_SCALE_MASK},
  {"ADAPT_TARGET.ALPHA",         DM_ADAPT_ALPHA_MASK},
  {"ADAPT_UPDATES.COUNT",        0xFFFFFFFFu},
  {"SEQ_CTRL.AUTO",              DM_SEQ_CTRL_AUTO},
  {"SEQ_CTRL.MLSE",              DM_SEQ_CTRL_MLSE},
  {"SEQ_CTRL.PRBS_LOL",          DM_SEQ_CTRL_PRBS_LOL},
  {"SEQ_CTRL.TRACK",             DM_SEQ_CTRL_TRACK},
  {"SEQ_LOCK.WIN_LOG2",          DM_SEQ_LOCK_WIN_LOG2_MASK},
  {"SEQ_LOCK.THRESH",            DM_SEQ_LOCK_THRESH_MASK},
  {"SEQ_FREQ.STEP",              DM_SEQ_FREQ_STEP_MASK},
  {"SEQ_FREQ.BINS",              DM_SEQ_FREQ_BINS_MASK},
  {"SEQ_TIME.DWELL",             DM_SEQ_TIME_DWELL_MASK},
  {"SEQ_TIME.LOCK_GOOD",         DM_SEQ_TIME_LOCK_GOOD_MASK},
  {"SEQ_TIME.TRAIN",             DM_SEQ_TIME_TRAIN_MASK},
  {"SEQ_TIME.MLSE",              DM_SEQ_TIME_MLSE_MASK},
  {"SEQ_LIMIT.PHASE_TIMEOUT",    DM_SEQ_LIMIT_PHASE_TIMEOUT_MASK},
  {"SEQ_LIMIT.LOL_COUNT",        DM_SEQ_LIMIT_LOL_COUNT_MASK},
  {"SEQ_STATUS.STATE",           DM_SEQ_STATUS_STATE_MASK},
  {"SEQ_STATUS.CAUSE",           DM_SEQ_STATUS_CAUSE_MASK},
  {"SEQ_STATUS.BIN",             DM_SEQ_STATUS_BIN_MASK},
  {"SEQ_STATUS.PRESET",          DM_SEQ_STATUS_PRESET_MASK},
  {"SEQ_STATUS.LAST",            DM_SEQ_STATUS_LAST_MASK},
  {"SEQ_STATUS.LAST_VALID",      DM_SEQ_STATUS_LAST_VALID},
  {"SEQ_STATUS.ORDER",           DM_SEQ_STATUS_ORDER_MASK},
  {"SEQ_RANK.COUNT",             DM_SEQ_RANK_COUNT_MASK},
  {"SEQ_RANK.LOG2",              DM_SEQ_RANK_LOG2_MASK},
  {"SEQ_RANK.STEP",              DM_SEQ_RANK_STEP_MASK},
  {"SEQ_EARLY.THRESH",           DM_SEQ_EARLY_THRESH_MASK},
  {"SEQ_EARLY.START",            DM_SEQ_EARLY_START_MASK},
  {"SEQ_SCORE.LO",               DM_SEQ_SCORE_LO_MASK},
  {"SEQ_SCORE.HI",               DM_SEQ_SCORE_HI_MASK},
  {"SEQ_RELOCKS.COUNT",          0xFFFFFFFFu},
  {"SEQ_CMD.RELOCK",             DM_SEQ_CMD_RELOCK},
  {"SEQ_LOCK_TIME.CYCLES",       0xFFFFFFFFu},
  {"CAL_CTRL.ENABLE",            DM_CAL_CTRL_ENABLE},
  {"CAL_CTRL.FREEZE",            DM_CAL_CTRL_FREEZE},
  {"CAL_CTRL.OFFSET_EN",         DM_CAL_CTRL_OFFSET_EN},
  {"CAL_CTRL.GAIN_EN",           DM_CAL_CTRL_GAIN_EN},
  {"CAL_CTRL.SKEW_EN",           DM_CAL_CTRL_SKEW_EN},
  {"CAL_CTRL.DECIDED",           DM_CAL_CTRL_DECIDED},
  {"CAL_CTRL.WIN_LOG2",          DM_CAL_CTRL_WIN_LOG2_MASK},
  {"CAL_CTRL.OFFSET_STEP",       DM_CAL_CTRL_OFFSET_STEP_MASK},
  {"CAL_CTRL.GAIN_STEP",         DM_CAL_CTRL_GAIN_STEP_MASK},
  {"CAL_CTRL.TRIM_STEP",         DM_CAL_CTRL_TRIM_STEP_MASK},
  {"CAL_SAT.LEVEL",              DM_CAL_SAT_LEVEL_MASK},
  {"CAL_SAT.COUNT",              DM_CAL_SAT_COUNT_MASK},
  {"CAL_STATUS.LEVEL",           DM_CAL_STATUS_LEVEL_MASK},
  {"CAL_SLICE.OFFSET",           DM_CAL_SLICE_OFFSET_MASK},
  {"CAL_SLICE.TRIM",             DM_CAL_SLICE_TRIM_MASK},
  {"CAL_SLICE.GAIN",             DM_CAL_SLICE_GAIN_MASK},
  {"CAL_SLICE.MANUAL",           DM_CAL_SLICE_MANUAL},
  {"MON_CMD.SNAPSHOT",           DM_MON_CMD_SNAPSHOT},
  {"MON_CMD.CLEAR",              DM_MON_CMD_CLEAR},
  {"MON_CMD.HIST_START",         DM_MON_CMD_HIST_START},
  {"MLSE_CTRL.STATES",           BT_MLSE_STATES_MASK},
  {"ADAPT_INIT.BETA",            BT_BETA_MASK},
  {"ADAPT_TARGET.BETA",          BT_BETA_MASK},
  {"LEVEL_INIT.BETA",            BT_BETA_MASK},
  {"LEVEL_WIDE.ENTRY",           DM_LEVEL_TABLE_MASK},
};

#define FIELD_COUNT ((int)(sizeof(fields) / sizeof(fields[0])))

static const reg_entry_t *reg_find(const char *name) {
  for (int i = 0; i < REG_COUNT; i++)
    if (!strcmp(regs[i].name, name)) return &regs[i];
  return NULL;
}

static const field_entry_t *field_find(const char *name) {
  for (int i = 0; i < FIELD_COUNT; i++)
    if (!strcmp(fields[i].name, name)) return &fields[i];
  return NULL;
}

int         tb_reg_count(void) { return REG_COUNT; }
const char *tb_reg_name(int index) { return (index >= 0 && index < REG_COUNT) ? regs[index].name : ""; }

int tb_reg_addr(const char *name) {
  const reg_entry_t *r = reg_find(name);
  return r ? (int)r->addr : -1;
}

int tb_reg_entries(const char *name) {
  const reg_entry_t *r = reg_find(name);
  return r ? r->entries : 0;
}

// The level tables and the preset that PRESET_SEL selects at reset are the
// arrays whose entries reset to different values. LEVEL_TABLE reaches entries
// 0 to 15 of the table in either build, which is 16a + 4a' + a'' with eight
// states, and LEVEL_WIDE 16 to 63 read 0 with four.
static unsigned level_reset(int entry) {
  if (model_states == 8) return (unsigned)(4096 * (2 * ((entry & 63) >> 4) - 3));
  return entry < (int)DM_LEVEL_ENTRIES ? DM_LEVEL_TABLE_RESET(entry) : 0;
}

unsigned tb_reg_reset(const char *name, int entry) {
  const reg_entry_t *r = reg_find(name);
  if (!r) return 0;
  if (r->addr == DM_LEVEL_TABLE(0) || r->addr == BT_LEVEL_WIDE(0)) return level_reset(entry);
  if (r->addr == DM_PRESET_COEF(0)) return (unsigned)dm_preset_reset[0][entry & (DM_TAPS - 1)];
  if (r->addr == DM_PRESET_CURSOR) return (unsigned)dm_preset_reset[0][DM_TAPS];
  if (r->addr == DM_MLSE_CTRL) return r->reset | (unsigned)model_states << BT_MLSE_STATES_LSB;
  return entry ? r->reset_rest : r->reset;
}

int tb_reg_access(const char *name) {
  const reg_entry_t *r = reg_find(name);
  return r ? r->access : -1;
}

// The BETA fields hold state only with eight states. MLSE_CTRL.STATES is a
// constant, so it is left out of the mask of MLSE_CTRL and in its reset.
unsigned tb_reg_mask(const char *name) {
  const reg_entry_t *r = reg_find(name);
  if (!r) return 0;
  int beta = r->addr == DM_ADAPT_INIT || r->addr == DM_ADAPT_TARGET || r->addr == DM_LEVEL_INIT;
  return r->mask | (beta && model_states == 8 ? BT_BETA_MASK : 0);
}

// Mask of one entry of an array, 0 for an entry that reads 0 and ignores
// writes (LEVEL_WIDE 16 to 63 with four states)
unsigned tb_reg_entry_mask(const char *name, int entry) {
  const reg_entry_t *r = reg_find(name);
  if (!r || entry < 0 || entry >= r->entries) return 0;
  if (r->addr == BT_LEVEL_WIDE(0) && model_states != 8 && entry >= (int)DM_LEVEL_ENTRIES) return 0;
  return tb_reg_mask(name);
}

int tb_reg_sign_bits(const char *name) {
  const reg_entry_t *r = reg_find(name);
  return r ? r->sign_bits : 0;
}

int tb_reg_map_size(void) { return (int)DM_MAP_SIZE; }
int tb_reg_cal_range_base(void) { return (int)DM_CAL_RANGE_BASE; }
int tb_reg_mon_range_end(void) { return (int)DM_MON_RANGE_END; }

int tb_reg_mapped(int addr) {
  unsigned word = (unsigned)addr & 0xFFCu;
  for (int i = 0; i < REG_COUNT; i++)
    if (word >= regs[i].addr && word < regs[i].addr + 4u * (unsigned)regs[i].entries) return 1;
  return 0;
}

int tb_field_lsb(const char *name) {
  const field_entry_t *f = field_find(name);
  if (!f || !f->mask) return -1;
  return __builtin_ctz(f->mask);
}

unsigned tb_field_mask(const char *name) {
  const field_entry_t *f = field_find(name);
  return f ? f->mask : 0;
}

// -----------------------------------------------------------------------------
// Full-length Viterbi against the lane decisions
// -----------------------------------------------------------------------------
// Runs of consecutive late-tap vectors are kept whole and checked when the
// run ends. Only vectors with both neighbours in the run are judged, since
// their blocks reach into them.
typedef struct {
  int      shift;
  int16_t  table[BT_LEVEL_WIDE_ENTRIES];
  int      lanes;
  int64_t  first;
  int64_t  count;
  int64_t  capacity;
  int16_t *y;
  uint8_t *sym;
  uint8_t *mlse;
  int64_t  runs;
  int64_t  blocks;
  int64_t  deficits;
  int64_t  merges;
  int64_t  mismatches;
} viterbi_t;

static viterbi_t vit;

// -----------------------------------------------------------------------------
// Eight-state full-length run
// -----------------------------------------------------------------------------
// The trellis state after each symbol, metrics less the lowest, is kept so
// that each block can be started from the full-length run's state ahead of
// its window. New state s = 2a + u takes candidate k = 2m + t from
// p = 4m + 2u + t, with a' = 2m + u and a'' = 2 h[p] + t.
typedef struct {
  int     pm[DM_BT_MLSE8_STATES];
  uint8_t member;
} viterbi8_state_t;

static int viterbi8_source(int s, int k) { return 4 * (k >> 1) + 2 * (s & 1) + (k & 1); }

static int viterbi8_entry(int s, int k, int member) {
  return 16 * (s >> 1) + 4 * (2 * (k >> 1) + (s & 1)) + 2 * member + (k & 1);
}

static int viterbi8_le(const int64_t *c, int x, int y) { return c[x] <= c[y]; }

static int viterbi8_tree(const int64_t *c) {
  int w01 = viterbi8_le(c, 0, 1) ? 0 : 1;
  int w23 = viterbi8_le(c, 2, 3) ? 2 : 3;
  return viterbi8_le(c, w01, w23) ? w01 : w23;
}

static void viterbi8_full(int64_t n, uint8_t *sym, viterbi8_state_t *after) {
  uint16_t *decision = (uint16_t *)malloc((size_t)n * sizeof(uint16_t));
  if (!decision) abort();
  int64_t pm[DM_BT_MLSE8_STATES] = {0};
  uint8_t member = 0;
  for (int64_t q = 0; q < n; q++) {
    int bm[BT_LEVEL_WIDE_ENTRIES];
    int64_t next[DM_BT_MLSE8_STATES];
    uint8_t next_member = 0;
    for (int i = 0; i < BT_LEVEL_WIDE_ENTRIES; i++) bm[i] = dm_bt_mlse_bm(vit.y[q], vit.table[i], vit.shift);
    decision[q] = 0;
    for (int s = 0; s < DM_BT_MLSE8_STATES; s++) {
      int64_t c[4];
      for (int k = 0; k < 4; k++) {
        int p = viterbi8_source(s, k);
        c[k] = pm[p] + bm[viterbi8_entry(s, k, member >> p & 1)];
      }
      int win = viterbi8_tree(c);
      next[s] = c[win];
      next_member |= (uint8_t)((win >> 1) << s);
      decision[q] |= (uint16_t)(win << (2 * s));
    }
    int64_t lowest = next[0];
    for (int s = 1; s < DM_BT_MLSE8_STATES; s++)
      if (next[s] < lowest) lowest = next[s];
    for (int s = 0; s < DM_BT_MLSE8_STATES; s++) {
      pm[s] = next[s] - lowest;
      after[q].pm[s] = (int)pm[s];
    }
    member = next_member;
    after[q].member = member;
  }

  // best state by the tree over pairs, the lower state on a tie
  int left = viterbi8_tree(pm), right = 4 + viterbi8_tree(pm + 4);
  int state = pm[left] <= pm[right] ? left : right;
  for (int64_t q = n - 1; q >= 0; q--) {
    sym[q] = (uint8_t)(state >> 1);
    state = viterbi8_source(state, decision[q] >> (2 * state) & 3);
  }
  free(decision);
}

// A block is an overlap-deficit event when it fails the merge check or when
// its zero start leaves step 16 in another state than the full-length run
static void viterbi8_check_run(void) {
  int     lanes = vit.lanes;
  int64_t n = vit.count * lanes;
  uint8_t *full = (uint8_t *)malloc((size_t)n);
  viterbi8_state_t *after = (viterbi8_state_t *)malloc((size_t)n * sizeof(viterbi8_state_t));
  if (!full || !after) abort();
  viterbi8_full(n, full, after);
  vit.runs++;

  for (int64_t k = 1; k + 1 < vit.count; k++) {
    if (!vit.mlse[k]) continue;
    for (int b = 0; b < lanes / 32; b++) {
      int64_t start = k * lanes + 32 * b;
      const int16_t *y = &vit.y[start - 16];
      uint8_t block_sym[32], block_rel[32];
      int merge;
      dm_bt_mlse8_block(y, vit.table, vit.shift, 0, block_sym, block_rel, &merge);
      int deficit = merge || !dm_bt_mlse8_from(y, vit.table, vit.shift, after[start - 17].pm,
                                               after[start - 17].member);
      vit.blocks++;
      vit.merges += merge;
      vit.deficits += deficit;
      if (!deficit && memcmp(&vit.sym[start], &full[start], 32)) vit.mismatches++;
    }
  }
  free(after);
  free(full);
  vit.count = 0;
}

static void viterbi_check_run(void) {
  if (model_states == 8 && vit.count >= 3) {
    viterbi8_check_run();
    return;
  }
  int     lanes = vit.lanes;
  int64_t n = vit.count * lanes;
  if (vit.count < 3) {
    vit.count = 0;
    return;
  }
  uint8_t *full = (uint8_t *)malloc((size_t)n);
  if (!full) abort();
  dm_bt_viterbi(vit.y, n, vit.table, vit.shift, full);
  vit.runs++;

  for (int64_t k = 1; k + 1 < vit.count; k++) {
    if (!vit.mlse[k]) continue;
    for (int b = 0; b < lanes / 32; b++) {
      int64_t start = k * lanes + 32 * b;
      int16_t y[64];
      memcpy(y, &vit.y[start - 16], sizeof(y));
      uint8_t block_sym[32], block_rel[32];
      int     merge;
      dm_bt_mlse_block(y, vit.table, vit.shift, 0, block_sym, block_rel, &merge);
      int deficit = dm_bt_mlse_deficit(y, vit.table, vit.shift);
      vit.blocks++;
      vit.merges += merge;
      vit.deficits += deficit;
      if (!deficit && memcmp(&vit.sym[start], &full[start], 32)) vit.mismatches++;
    }
  }
  free(full);
  vit.count = 0;
}

void tb_viterbi_reset(int shift) {
  free(vit.y);
  free(vit.sym);
  free(vit.mlse);
  memset(&vit, 0, sizeof(vit));
  vit.shift = shift & 7;
  vit.lanes = model_lanes ? model_lanes : chan_lanes;
}

// Rounded level table entry, 0 to 15, or 0 to 63 in the eight-state build
void tb_viterbi_table(int index, int value) {
  vit.table[index & (model_states == 8 ? BT_LEVEL_WIDE_ENTRIES - 1 : DM_LEVEL_ENTRIES - 1)] =
      (int16_t)value;
}

void tb_viterbi_push(int64_t vector, const svBitVecVal *y, const svBitVecVal *lane_sym,
                     int lane_mlse) {
  int lanes = vit.lanes;
  if (lanes <= 0) return;
  if (vit.count && vector != vit.first + vit.count) viterbi_check_run();
  if (!vit.count) vit.first = vector;
  if (vit.count == vit.capacity) {
    vit.capacity = vit.capacity ? 2 * vit.capacity : 1024;
    vit.y = (int16_t *)realloc(vit.y, sizeof(int16_t) * (size_t)(vit.capacity * lanes));
    vit.sym = (uint8_t *)realloc(vit.sym, (size_t)(vit.capacity * lanes));
    vit.mlse = (uint8_t *)realloc(vit.mlse, (size_t)vit.capacity);
    if (!vit.y || !vit.sym || !vit.mlse) abort();
  }
  int64_t base = vit.count * lanes;
  for (int p = 0; p < lanes; p++) {
    vit.y[base + p] = (int16_t)sign_extend(vec_get(y, 10 * p, 10), 10);
    vit.sym[base + p] = (uint8_t)vec_get(lane_sym, 2 * p, 2);
  }
  vit.mlse[vit.count] = lane_mlse != 0;
  vit.count++;
}

int tb_viterbi_finish(int64_t *blocks, int64_t *deficit_events, int64_t *merge_events,
                      int64_t *mismatched_blocks) {
  viterbi_check_run();
  *blocks = vit.blocks;
  *deficit_events = vit.deficits;
  *merge_events = vit.merges;
  *mismatched_blocks = vit.mismatches;
  printf("INFO    full-length Viterbi: %lld runs, %lld blocks, %lld deficit events "
         "(%lld merge failures), %lld mismatched blocks\n",
         (long long)vit.runs, (long long)vit.blocks, (long long)vit.deficits,
         (long long)vit.merges, (long long)vit.mismatches);
  return vit.mismatches ? 1 : 0;
}
