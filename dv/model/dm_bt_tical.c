// =============================================================================
// dm_bt_tical.c : TI-ADC calibration of the bit-true lane model
// =============================================================================
#include "dm_bt_int.h"

#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Sizes and limits
// -----------------------------------------------------------------------------
#define CAL_PROCESS       72
#define CAL_WIN_MIN       4
#define CAL_FRAC          4
#define CAL_OFFSET_MIN    (-2048)
#define CAL_OFFSET_MAX    2032
#define CAL_GAIN_MAX      16368
#define CAL_GAIN_UNITY    8192
#define CAL_TRIM_MIN      (-512)
#define CAL_TRIM_MAX      496
#define CAL_LEVEL_MAX     127
#define CAL_RECIP_SHIFT   12
#define CAL_IMG_RING      16
#define CAL_IMG_MASK      (CAL_IMG_RING - 1)

typedef struct {
  int64_t  cycle;
  uint32_t level;
  uint32_t saturated;
  uint32_t updates;
  uint32_t value[DM_BT_SLICES];
} cal_img_t;

typedef struct {
  uint32_t ctrl;
  uint32_t sat;
  uint32_t slice[DM_BT_SLICES];
} cal_regs_t;

struct bt_tical {
  cal_regs_t reg;                   // written values
  cal_regs_t seen;                  // as the unit sees them this cycle

  // period
  int      count;                   // t
  int      win_log2;
  int      los_seen;
  int64_t  error_sum[DM_BT_SLICES]; // E, M, D and H
  int64_t  mag_sum[DM_BT_SLICES];
  int64_t  skew_sum[DM_BT_SLICES];
  int64_t  hit_sum[DM_BT_SLICES];

  // taken in the cycle with t = N
  uint32_t ctrl_held;
  int      sat_count_held;
  uint32_t manual_held;

  // correction state, 16 times the port value
  int      offset[DM_BT_SLICES];
  int      gain[DM_BT_SLICES];
  int      trim[DM_BT_SLICES];

  // status
  int      level;
  uint32_t saturated;
  uint32_t updates;

  cal_img_t img[CAL_IMG_RING];
};

// -----------------------------------------------------------------------------
// Register fields
// -----------------------------------------------------------------------------
static int ctrl_field(uint32_t word, int lsb, uint32_t mask) { return (int)((word & mask) >> lsb); }

static int slice_offset(uint32_t word) { return bt_sext(word & DM_CAL_SLICE_OFFSET_MASK, 8); }

static int slice_trim(uint32_t word) {
  return bt_sext((word & DM_CAL_SLICE_TRIM_MASK) >> DM_CAL_SLICE_TRIM_LSB, 6);
}

static int slice_gain(uint32_t word) {
  return (int)((word & DM_CAL_SLICE_GAIN_MASK) >> DM_CAL_SLICE_GAIN_LSB);
}

static int port_of(int state) { return (state + (1 << (CAL_FRAC - 1))) >> CAL_FRAC; }

static int clamp(int value, int lo, int hi) { return value < lo ? lo : (value > hi ? hi : value); }

static int sign_of(int64_t value) { return value > 0 ? 1 : (value < 0 ? -1 : 0); }

static int level_of(int x, int level) {
  if (x >= 2 * level) return 3;
  if (x >= 0) return 1;
  if (x >= -2 * level) return -1;
  return -3;
}

// round(4096 / n), no ties for n up to 32
static int64_t recip(int n) { return ((1 << (CAL_RECIP_SHIFT + 1)) / n + 1) >> 1; }

static uint32_t value_word(const struct bt_tical *u, int s) {
  uint32_t offset = (uint32_t)port_of(u->offset[s]) & 0xFFu;
  uint32_t trim = (uint32_t)port_of(u->trim[s]) & 0xFFu;
  uint32_t gain = (uint32_t)port_of(u->gain[s]);
  return offset | trim << DM_CAL_SLICE_TRIM_LSB | gain << DM_CAL_SLICE_GAIN_LSB;
}

// -----------------------------------------------------------------------------
// Life cycle
// -----------------------------------------------------------------------------
static void regs_reset(struct bt_tical *u) {
  u->reg.ctrl = DM_CAL_CTRL_RESET;
  u->reg.sat = DM_CAL_SAT_RESET;
  for (int s = 0; s < DM_BT_SLICES; s++) u->reg.slice[s] = DM_CAL_SLICE_RESET;
}

static void load(struct bt_tical *u, int every) {
  for (int s = 0; s < DM_BT_SLICES; s++) {
    uint32_t word = u->seen.slice[s];
    if (!every && !(word & DM_CAL_SLICE_MANUAL)) continue;
    u->offset[s] = 16 * slice_offset(word);
    u->gain[s] = 16 * slice_gain(word);
    u->trim[s] = 16 * slice_trim(word);
  }
}

static void clear_sums(struct bt_tical *u) {
  memset(u->error_sum, 0, sizeof(u->error_sum));
  memset(u->mag_sum, 0, sizeof(u->mag_sum));
  memset(u->skew_sum, 0, sizeof(u->skew_sum));
  memset(u->hit_sum, 0, sizeof(u->hit_sum));
  u->los_seen = 0;
}

void bt_tical_create(dm_bt_t *m) {
  struct bt_tical *u = (struct bt_tical *)calloc(1, sizeof(*u));
  if (!u) abort();
  regs_reset(u);
  u->seen = u->reg;
  load(u, 1);
  for (int i = 0; i < CAL_IMG_RING; i++) u->img[i].cycle = -1;
  m->tical = u;
}

void bt_tical_free(dm_bt_t *m) {
  free(m->tical);
  m->tical = NULL;
}

// -----------------------------------------------------------------------------
// Terms of the current cycle
// -----------------------------------------------------------------------------
// The term of cycle t takes the vector at the unit input in cycle t - 1,
// which is ADC vector t - 5, with neighbours from vectors t - 6 and t - 4.
static void accumulate(dm_bt_t *m, struct bt_tical *u) {
  int64_t t = m->cycle;
  if (!m->rst_n || !bt_valid_at(m, t - 6, 6)) return;
  const bt_vec_t *before = bt_vector(m, t - 6);
  const bt_vec_t *now = bt_vector(m, t - 5);
  const bt_vec_t *after = bt_vector(m, t - 4);
  if (!before || !now || !after) return;

  int decided = (u->seen.ctrl & DM_CAL_CTRL_DECIDED) != 0;
  int level = decided ? u->level : 0;
  int hit_level = ctrl_field(u->seen.sat, DM_CAL_SAT_LEVEL_LSB, DM_CAL_SAT_LEVEL_MASK);
  int lanes = m->lanes;

  for (int s = 0; s < DM_BT_SLICES; s++) {
    int x = now->c[s];
    int prev = s ? now->c[s - 1] : before->c[lanes - 1];
    int next = s + 1 < lanes ? now->c[s + 1] : after->c[0];
    int error = x - level * level_of(x, level);
    int skew = 0;
    if (next >= 0 && prev < 0) skew = error;
    else if (next < 0 && prev >= 0) skew = -error;
    int magnitude = abs(x);
    u->error_sum[s] += error;
    u->mag_sum[s] += magnitude;
    u->skew_sum[s] += skew;
    u->hit_sum[s] += magnitude >= hit_level || (now->rail >> s & 1);
  }
}

// -----------------------------------------------------------------------------
// Update at the end of a period
// -----------------------------------------------------------------------------
static void update(struct bt_tical *u, uint32_t saturated) {
  uint32_t ctrl = u->ctrl_held;
  int offset_step = 1 << ctrl_field(ctrl, DM_CAL_CTRL_OFFSET_STEP_LSB, DM_CAL_CTRL_OFFSET_STEP_MASK);
  int gain_step = 1 << ctrl_field(ctrl, DM_CAL_CTRL_GAIN_STEP_LSB, DM_CAL_CTRL_GAIN_STEP_MASK);
  int trim_step = 1 << ctrl_field(ctrl, DM_CAL_CTRL_TRIM_STEP_LSB, DM_CAL_CTRL_TRIM_STEP_MASK);
  uint32_t free_slices = ~saturated & ~u->manual_held;
  uint32_t offset_set = (ctrl & DM_CAL_CTRL_OFFSET_EN) ? free_slices : 0;
  uint32_t gain_set = (ctrl & DM_CAL_CTRL_GAIN_EN) ? free_slices : 0;
  uint32_t trim_set = 0;
  if (ctrl & DM_CAL_CTRL_SKEW_EN) {
    uint32_t rotate_up = saturated << 1 | saturated >> 31;
    uint32_t rotate_down = saturated >> 1 | saturated << 31;
    trim_set = free_slices & ~rotate_up & ~rotate_down;
  }

  // relative measures over the updating slices
  int gain_count = 0, trim_count = 0;
  int64_t mag_total = 0, skew_total = 0;
  for (int s = 0; s < DM_BT_SLICES; s++) {
    if (gain_set >> s & 1) {
      gain_count++;
      mag_total += u->mag_sum[s];
    }
    if (trim_set >> s & 1) {
      trim_count++;
      skew_total += u->skew_sum[s];
    }
  }

  // sign steps
  int gain_next[DM_BT_SLICES], trim_next[DM_BT_SLICES];
  int64_t gain_common = 0, trim_common = 0;
  for (int s = 0; s < DM_BT_SLICES; s++) {
    if (offset_set >> s & 1) {
      int next = u->offset[s] - sign_of(u->error_sum[s]) * offset_step;
      u->offset[s] = clamp(next, CAL_OFFSET_MIN, CAL_OFFSET_MAX);
    }
    gain_next[s] = u->gain[s];
    trim_next[s] = u->trim[s];
    if (gain_set >> s & 1) {
      gain_next[s] -= sign_of(gain_count * u->mag_sum[s] - mag_total) * gain_step;
      gain_common += gain_next[s] - CAL_GAIN_UNITY;
    }
    if (trim_set >> s & 1) {
      trim_next[s] -= sign_of(trim_count * u->skew_sum[s] - skew_total) * trim_step;
      trim_common += trim_next[s];
    }
  }

  // common mode
  int64_t half = 1 << (CAL_RECIP_SHIFT - 1);
  int gain_shift = gain_count ? (int)((gain_common * recip(gain_count) + half) >> CAL_RECIP_SHIFT) : 0;
  int trim_shift = trim_count ? (int)((trim_common * recip(trim_count) + half) >> CAL_RECIP_SHIFT) : 0;
  for (int s = 0; s < DM_BT_SLICES; s++) {
    if (gain_set >> s & 1) u->gain[s] = clamp(gain_next[s] - gain_shift, 0, CAL_GAIN_MAX);
    if (trim_set >> s & 1) u->trim[s] = clamp(trim_next[s] - trim_shift, CAL_TRIM_MIN, CAL_TRIM_MAX);
  }
}

// -----------------------------------------------------------------------------
// Edge ending the current cycle
// -----------------------------------------------------------------------------
void bt_tical_edge(dm_bt_t *m) {
  struct bt_tical *u = m->tical;
  int enable = (u->seen.ctrl & DM_CAL_CTRL_ENABLE) != 0;

  if (!m->rst_n) {
    u->count = 0;
    clear_sums(u);
    u->saturated = 0;
    u->updates = 0;
    u->level = 0;
    for (int s = 0; s < DM_BT_SLICES; s++) {
      u->offset[s] = 0;
      u->gain[s] = CAL_GAIN_UNITY;
      u->trim[s] = 0;
    }
    return;
  }

  if (u->count == 0) {
    int win = ctrl_field(u->seen.ctrl, DM_CAL_CTRL_WIN_LOG2_LSB, DM_CAL_CTRL_WIN_LOG2_MASK);
    u->win_log2 = win < CAL_WIN_MIN ? CAL_WIN_MIN : win;
    clear_sums(u);
  }
  int length = 1 << u->win_log2;
  int count = u->count;

  if (count < length) {
    accumulate(m, u);
    u->los_seen |= m->los;
  }
  if (count == length) {
    u->ctrl_held = u->seen.ctrl;
    u->sat_count_held = ctrl_field(u->seen.sat, DM_CAL_SAT_COUNT_LSB, DM_CAL_SAT_COUNT_MASK);
    u->manual_held = 0;
    for (int s = 0; s < DM_BT_SLICES; s++)
      if (u->seen.slice[s] & DM_CAL_SLICE_MANUAL) u->manual_held |= 1u << s;
  }

  if (count == length + CAL_PROCESS - 1) {
    uint32_t saturated = 0;
    int64_t mag_all = 0;
    for (int s = 0; s < DM_BT_SLICES; s++) {
      if (u->hit_sum[s] > u->sat_count_held) saturated |= 1u << s;
      mag_all += u->mag_sum[s];
    }
    int made = (u->ctrl_held & DM_CAL_CTRL_ENABLE) && !(u->ctrl_held & DM_CAL_CTRL_FREEZE) &&
               !u->los_seen;
    if (made) {
      update(u, saturated);
      if (u->updates != 0xFFFFFFFFu) u->updates++;
    }
    u->saturated = saturated;
    int64_t level = mag_all >> (u->win_log2 + 6);
    u->level = level > CAL_LEVEL_MAX ? CAL_LEVEL_MAX : (int)level;
    u->count = 0;
  } else {
    u->count = count + 1;
  }

  // a load wins over the update at the same edge
  if (count < length || count == length + CAL_PROCESS - 1) load(u, !enable);
}

// After the register file edge. The enable and the state after this edge
// select the corrections of vector cycle + 2 and skew_trim in that cycle.
void bt_tical_after(dm_bt_t *m, bt_cfg_t *cfg) {
  struct bt_tical *u = m->tical;
  if (!m->presetn) regs_reset(u);
  u->seen = u->reg;
  if (!(u->reg.ctrl & DM_CAL_CTRL_ENABLE)) return;
  for (int s = 0; s < DM_BT_SLICES; s++) {
    cfg->offset[s] = port_of(u->offset[s]);
    cfg->gain[s] = port_of(u->gain[s]);
    m->trim_hist[(m->cycle + 2) & 3][s] = (int8_t)port_of(u->trim[s]);
  }
}

void bt_tical_begin(dm_bt_t *m) {
  struct bt_tical *u = m->tical;
  cal_img_t *im = &u->img[m->cycle & CAL_IMG_MASK];
  im->cycle = m->cycle;
  im->level = (uint32_t)u->level;
  im->saturated = u->saturated;
  im->updates = u->updates;
  for (int s = 0; s < DM_BT_SLICES; s++) im->value[s] = value_word(u, s);
}

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
static uint32_t byte_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++)
    if (strb >> i & 1) mask |= 0xFFu << (8 * i);
  return mask;
}

static uint32_t merge(uint32_t old, uint32_t wdata, uint32_t strb, uint32_t mask) {
  uint32_t bytes = byte_mask(strb);
  return ((old & ~bytes) | (wdata & bytes)) & mask;
}

static int is_slice(uint32_t addr) { return addr >= DM_CAL_SLICE(0) && addr < DM_CAL_SLICE(32); }

static int is_value(uint32_t addr) { return addr >= DM_CAL_VALUE(0) && addr < DM_CAL_VALUE(32); }

// Status and port values, 0 for a register that is not one of them
static int image_read(const cal_img_t *im, uint32_t addr, uint32_t *value) {
  switch (addr) {
    case DM_CAL_STATUS:     *value = im->level; return 1;
    case DM_CAL_SATURATED:  *value = im->saturated; return 1;
    case DM_CAL_UPDATES:    *value = im->updates; return 1;
    default:                break;
  }
  if (is_value(addr)) {
    *value = im->value[(addr - DM_CAL_VALUE(0)) / 4];
    return 1;
  }
  return 0;
}

// Returns 1 when the access hits the calibration range
int bt_tical_apb(dm_bt_t *m, int write, uint32_t addr, uint32_t wdata, uint32_t strb,
                 uint32_t *rdata, uint32_t *rmask, int *err) {
  struct bt_tical *u = m->tical;
  if (addr < DM_CAL_RANGE_BASE || addr >= DM_CAL_RANGE_END) return 0;
  *rdata = 0;
  *rmask = 0xFFFFFFFFu;
  *err = 0;

  int read_only = addr == DM_CAL_STATUS || addr == DM_CAL_SATURATED || addr == DM_CAL_UPDATES ||
                  is_value(addr);
  int mapped = read_only || addr == DM_CAL_CTRL || addr == DM_CAL_SAT || is_slice(addr);
  if (!mapped) {
    *err = 1;
    return 1;
  }

  if (!write) {
    const cal_img_t *now = &u->img[m->cycle & CAL_IMG_MASK];
    if (addr == DM_CAL_CTRL) *rdata = u->reg.ctrl;
    else if (addr == DM_CAL_SAT) *rdata = u->reg.sat;
    else if (is_slice(addr)) *rdata = u->reg.slice[(addr - DM_CAL_SLICE(0)) / 4];
    else {
      image_read(now, addr, rdata);
      for (int i = 1; i <= DM_BT_READ_LAG; i++) {
        const cal_img_t *im = &u->img[(m->cycle - i) & CAL_IMG_MASK];
        uint32_t past = 0;
        if (im->cycle != m->cycle - i) break;
        image_read(im, addr, &past);
        *rmask &= ~(past ^ *rdata);
      }
    }
    return 1;
  }

  if (!strb) return 1;
  if (read_only) {
    *err = 1;
    return 1;
  }
  if (addr == DM_CAL_CTRL) u->reg.ctrl = merge(u->reg.ctrl, wdata, strb, DM_CAL_CTRL_MASK);
  else if (addr == DM_CAL_SAT) u->reg.sat = merge(u->reg.sat, wdata, strb, DM_CAL_SAT_MASK);
  else {
    uint32_t *word = &u->reg.slice[(addr - DM_CAL_SLICE(0)) / 4];
    *word = merge(*word, wdata, strb, DM_CAL_SLICE_MASK);
  }
  return 1;
}

// Every bit of seen must match the model in some cycle of the window
int bt_tical_read_ok(const dm_bt_t *m, uint32_t addr, uint32_t seen, int *ok) {
  const struct bt_tical *u = m->tical;
  uint32_t value = 0;
  if (addr < DM_CAL_RANGE_BASE || addr >= DM_CAL_RANGE_END) return 0;
  if (!image_read(&u->img[m->cycle & CAL_IMG_MASK], addr, &value)) {
    if (addr == DM_CAL_CTRL) value = u->reg.ctrl;
    else if (addr == DM_CAL_SAT) value = u->reg.sat;
    else if (is_slice(addr)) value = u->reg.slice[(addr - DM_CAL_SLICE(0)) / 4];
    *ok = seen == value;
    return 1;
  }
  uint32_t matched = ~(value ^ seen);
  for (int i = 1; i <= DM_BT_READ_LAG; i++) {
    const cal_img_t *im = &u->img[(m->cycle - i) & CAL_IMG_MASK];
    if (im->cycle != m->cycle - i) break;
    image_read(im, addr, &value);
    matched |= ~(value ^ seen);
  }
  *ok = matched == 0xFFFFFFFFu;
  return 1;
}

// -----------------------------------------------------------------------------
// Queries
// -----------------------------------------------------------------------------
int dm_bt_cal_offset(const dm_bt_t *m, int slice) { return port_of(m->tical->offset[slice & 31]); }

int dm_bt_cal_gain(const dm_bt_t *m, int slice) { return port_of(m->tical->gain[slice & 31]); }

int dm_bt_cal_trim(const dm_bt_t *m, int slice) { return port_of(m->tical->trim[slice & 31]); }

int dm_bt_cal_saturated(const dm_bt_t *m, int slice) {
  return (int)(m->tical->saturated >> (slice & 31) & 1);
}

int dm_bt_cal_level(const dm_bt_t *m) { return m->tical->level; }

uint32_t dm_bt_cal_updates(const dm_bt_t *m) { return m->tical->updates; }

int dm_bt_cal_period(const dm_bt_t *m) { return m->tical->count; }
