// =============================================================================
// dm_bt.c : lane data path, coefficient banks and output stream
// =============================================================================
#include "dm_bt_int.h"
#include "dm_bt_mlse8.h"
#include "dm_presets.h"

#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Arithmetic kernels
// -----------------------------------------------------------------------------
static int sat(int value, int bits) {
  int hi = (1 << (bits - 1)) - 1;
  int lo = -(1 << (bits - 1));
  return value > hi ? hi : (value < lo ? lo : value);
}

int bt_sext(uint32_t value, int bits) {
  uint32_t sign = 1u << (bits - 1);
  value &= (sign << 1) - 1;
  return (int)(value ^ sign) - (int)sign;
}

int dm_bt_correct(int x, int offset, int gain) {
  int product = (2 * x + offset) * gain + 512;
  return sat(product >> 10, 8);
}

int dm_bt_ffe_round(int64_t sum) {
  int64_t shifted = (sum + 32) >> 6;
  if (shifted > 511) return 511;
  if (shifted < -512) return -512;
  return (int)shifted;
}

int dm_bt_slice(int y, int thr_lo, int thr_mid, int thr_hi, int margin,
                int *rel) {
  int sym = y >= thr_hi ? 3 : y >= thr_mid ? 2 : y >= thr_lo ? 1 : 0;
  int d_lo = abs(y - thr_lo);
  int d_mid = abs(y - thr_mid);
  int d_hi = abs(y - thr_hi);
  int d = d_lo < d_mid ? d_lo : d_mid;
  if (d_hi < d) d = d_hi;
  if (rel) *rel = d >= margin;
  return sym;
}

void dm_bt_derived_thresholds(int scale, int *lo, int *mid, int *hi) {
  *lo = sat(-2 * scale, 10);
  *mid = 0;
  *hi = sat(2 * scale, 10);
}

int dm_bt_gray(int level) {
  static const int table[4] = {0, 1, 3, 2};
  return table[level & 3];
}

void bt_set_identity(bt_set_t *s) {
  memset(s, 0, sizeof(*s));
  s->coef[0] = 256;
}

// -----------------------------------------------------------------------------
// Reset history
// -----------------------------------------------------------------------------
static int64_t last_low_at(const dm_bt_t *m, int64_t c) {
  if (c < 0) return -1;
  if (c > m->cycle) c = m->cycle;
  if (m->cycle - c >= CYC_RING) return c;  // too old to tell, treat as reset
  return m->last_low[c & CYC_MASK];
}

// Vector v is at a point of depth d with valid set in cycle v + d when rst_n
// was high in every cycle from v to v + d - 1.
int bt_valid_at(const dm_bt_t *m, int64_t v, int d) {
  if (v < 0) return 0;
  if (v + d > m->cycle) return 0;
  return last_low_at(m, v + d - 1) < v;
}

int dm_bt_valid_at(const dm_bt_t *m, int64_t v, int d) { return bt_valid_at(m, v, d); }

static bt_vec_t *vec_at(const dm_bt_t *m, int64_t v) {
  if (v < 0) return NULL;
  bt_vec_t *e = &m->vec[v & VEC_MASK];
  return e->number == v ? e : NULL;
}

// -----------------------------------------------------------------------------
// Life cycle
// -----------------------------------------------------------------------------
static void prbs_reset(dm_bt_t *m) {
  m->prbs_hist = 0;
  m->prbs_ref = 0;
  m->prbs_locked = 0;
  m->prbs_clean = 0;
}

static void coef_reset(dm_bt_t *m) {
  bt_set_identity(&m->active);
  bt_set_identity(&m->shadow);
  bt_set_identity(&m->staging);
  for (int i = 0; i < PRESETS; i++) {
    for (int k = 0; k < DM_BT_TAPS; k++) m->preset[i].coef[k] = (int16_t)dm_preset_reset[i][k];
    m->preset[i].cursor = dm_preset_reset[i][DM_BT_CURSOR_INDEX] & 31;
  }
  m->preset_sel = 0;
  m->owner_reg = 0;
  m->owner_eff = 0;
  memset(m->pend, 0, sizeof(m->pend));
  m->last_src = DM_BT_SRC_NONE;
  m->commit_count = 0;
  m->took_last = 0;
}

dm_bt_t *dm_bt_create(int lanes) {
  if (lanes < 32 || lanes > DM_BT_LANES_MAX || lanes % 32) return NULL;
  dm_bt_t *m = (dm_bt_t *)calloc(1, sizeof(*m));
  if (!m) return NULL;
  m->vec = (bt_vec_t *)calloc(VEC_RING, sizeof(bt_vec_t));
  if (!m->vec) {
    free(m);
    return NULL;
  }
  m->lanes = lanes;
  m->states = 4;
  m->level_entries = DM_LEVEL_ENTRIES;
  m->first_position = 1;
  for (int i = 0; i < VEC_RING; i++) m->vec[i].number = -1;
  for (int i = 0; i < CYC_RING; i++) m->last_low[i] = -1;
  m->rst_n = 1;
  m->presetn = 1;
  bt_regs_reset(m);
  coef_reset(m);
  prbs_reset(m);
  bt_level_reset(m);
  bt_loops_create(m);
  bt_tical_create(m);
  bt_monitor_create(m);
  m->level_position = m->first_position;
  for (int i = 0; i < HIST_RING; i++) bt_level_table(m, m->table_hist[i]);
  m->last_commit_req = -1000;
  m->los = 1;
  m->los_decided = 1;
  for (int i = 0; i < LINE_RING; i++) m->los_line[i] = 1;
  m->gap_pending = 1;
  for (int i = 0; i < 4; i++) {
    bt_regs_snapshot(m, &m->cfg_ring[i]);
    m->set_ring[i] = m->active;
  }
  for (int i = 0; i < IMG_RING; i++) {
    memset(&m->img[i], 0, sizeof(bt_img_t));
    m->img[i].cycle = -1;
  }
  m->cycle = -1;
  return m;
}

void dm_bt_free(dm_bt_t *m) {
  if (!m) return;
  bt_tical_free(m);
  bt_monitor_free(m);
  free(m->vec);
  free(m);
}

int dm_bt_lanes(const dm_bt_t *m) { return m->lanes; }

void dm_bt_set_options(dm_bt_t *m, uint32_t options) { m->options = options; }

// The eight-state build widens the level table and starts every position
// that reads sym[p-2] at 2. Both are reset state, so they are set again here.
void dm_bt_set_states(dm_bt_t *m, int states) {
  if (states != 4 && states != 8) return;
  m->states = states;
  m->level_entries = states == 8 ? BT_LEVEL_WIDE_ENTRIES : DM_LEVEL_ENTRIES;
  m->first_position = states == 8 ? 2 : 1;
  bt_level_reset(m);
  m->level_position = m->first_position;
  for (int i = 0; i < HIST_RING; i++) bt_level_table(m, m->table_hist[i]);
  m->loop.position = m->first_position;
  bt_monitor_restart(m);
}

int dm_bt_states(const dm_bt_t *m) { return m->states; }

int64_t dm_bt_cycle(const dm_bt_t *m) { return m->cycle; }

// -----------------------------------------------------------------------------
// Readable image of the current cycle
// -----------------------------------------------------------------------------
static void image_capture(dm_bt_t *m) {
  bt_img_t *im = &m->img[m->cycle & IMG_MASK];
  int locked = m->loop.locked;
  int path = m->loop.active ? m->loop.path : (m->act_dp_ctrl & DM_DP_CTRL_PATH_MLSE) != 0;
  int pending = 0;
  for (int s = 1; s <= 4; s++) pending |= m->pend[s];
  im->cycle = m->cycle;
  im->status = (m->los ? DM_STATUS_LOS : 0) |
               (m->prbs_lock_reg ? DM_STATUS_PRBS_LOCK : 0) |
               (locked ? DM_STATUS_LOCKED : 0) |
               (path ? DM_STATUS_PATH_MLSE : 0) |
               (m->owner_eff ? DM_STATUS_OWNER : 0) |
               (pending ? DM_STATUS_COMMIT_PENDING : 0) |
               (m->rst_n ? 0 : DM_STATUS_LANE_RESET) |
               (m->writing ? DM_STATUS_OUT_ACTIVE : 0) |
               (m->seq_hold ? DM_STATUS_SEQ_BANK : 0);
  im->irq_status = m->irq_status;
  im->irq_enable = m->irq_enable;
  im->presetn = m->presetn;
  im->prbs_errors = m->prbs_errors;
  im->prbs_beats = m->prbs_beats;
  im->occupancy = (uint32_t)m->fifo_count;
  im->out_drops = m->out_drops;
  im->coef_status = (pending ? DM_COEF_STATUS_PENDING : 0) |
                    ((uint32_t)m->last_src << DM_COEF_STATUS_LAST_SOURCE_LSB) |
                    ((uint32_t)(m->commit_count & 0xFFFF) << DM_COEF_STATUS_COUNT_LSB);
  im->active = m->active;
  memcpy(im->preset, m->preset, sizeof(im->preset));
  bt_loops_image(m, im);
}

static const bt_img_t *image_now(const dm_bt_t *m) {
  return &m->img[m->cycle & IMG_MASK];
}

// -----------------------------------------------------------------------------
// Loss of signal, one vector at the ingress output
// -----------------------------------------------------------------------------
static int los_run(int run, int hit) {
  if (!hit) return 0;
  return run < LOS_RUN_MAX ? run + 1 : LOS_RUN_MAX;
}

// A window takes every LOS setting in the cycle its first vector reaches the
// accumulator and keeps them until it is judged.
static void los_vector(dm_bt_t *m, const bt_vec_t *e) {
  const bt_cfg_t *w = &m->los_window;
  if (m->los_count == 0) bt_regs_snapshot(m, &m->los_window);
  for (int p = 0; p < 32; p++) m->los_sum += abs(e->c[p]);
  m->los_count++;
  if (m->los_count < (1 << w->los_win_log2)) return;

  int64_t measure = m->los_sum >> (5 + w->los_win_log2);
  int low = measure < w->los_low;
  int high = measure >= w->los_high;
  m->los_sum = 0;
  m->los_count = 0;
  m->los_low_run = los_run(m->los_low_run, low);
  m->los_high_run = los_run(m->los_high_run, high);
  int need_assert = w->los_assert ? w->los_assert : 1;
  int need_release = w->los_release ? w->los_release : 1;
  if (!m->los_decided && m->los_low_run >= need_assert) m->los_decided = 1;
  else if (m->los_decided && m->los_high_run >= need_release) m->los_decided = 0;
}

// -----------------------------------------------------------------------------
// Ingress of one vector
// -----------------------------------------------------------------------------
static void ingress_vector(dm_bt_t *m, bt_vec_t *e) {
  const bt_vec_t *prev = vec_at(m, e->number - 1);
  const bt_cfg_t *cfg = &e->cfg;
  int bypass = (m->options & DM_BT_OPT_BYPASS_INGRESS) != 0;
  e->rail = 0;
  for (int p = 0; p < m->lanes; p++) {
    int s = p & 31;
    int x = e->raw[p];
    if (!bypass && (cfg->align >> s & 1)) x = prev ? prev->raw[p] : 0;
    e->c[p] = bypass ? (int8_t)x : (int8_t)dm_bt_correct(x, cfg->offset[s], cfg->gain[s]);

    // Rail codes for the calibration's saturation test
    if (p < 32 && (x == 127 || x == -128)) e->rail |= 1u << p;
  }
}

// -----------------------------------------------------------------------------
// FFE, slicer, decoder and PRBS checker of one vector
// -----------------------------------------------------------------------------
static void prbs_vector(dm_bt_t *m, bt_vec_t *e) {
  int prbs_en = e->cfg.prbs_en;
  int burst = e->cfg.burst;
  if (m->options & DM_BT_OPT_PRBS_CYCLE) {
    prbs_en = (m->ctrl_seen & DM_CTRL_PRBS_EN) != 0;
    burst = (int)(m->prbs_cfg_seen & DM_PRBS_CFG_BURST_MASK);
  }
  int nbits = 2 * m->lanes;
  int locked = m->prbs_locked && prbs_en;
  uint32_t errors = 0;
  int clean = 1;
  uint32_t hist = m->prbs_hist;
  uint32_t ref = m->prbs_ref;

  for (int k = 0; k < nbits; k++) {
    uint32_t r = e->tdata[k >> 5] >> (k & 31) & 1;
    uint32_t predicted = (hist >> 27 & 1) ^ (hist >> 30 & 1);
    if (r != predicted) clean = 0;
    if (locked) {
      uint32_t expected = (ref >> 27 & 1) ^ (ref >> 30 & 1);
      errors += r ^ expected;
      ref = ((ref << 1) | expected) & 0x7FFFFFFFu;
    }
    hist = ((hist << 1) | r) & 0x7FFFFFFFu;
  }
  m->prbs_hist = hist;

  // An all-zero end state obeys the recurrence but is not the sequence
  if (hist == 0) clean = 0;

  e->prbs_counted = locked;
  e->prbs_errors = errors;
  if (!prbs_en) {
    m->prbs_locked = 0;
    m->prbs_clean = 0;
  } else if (locked) {
    m->prbs_ref = ref;
    if (burst && errors >= (uint32_t)burst) {
      m->prbs_locked = 0;
      m->prbs_clean = 0;
    }
  } else {
    m->prbs_clean = clean ? m->prbs_clean + 1 : 0;
    if (m->prbs_clean >= 2) {
      m->prbs_locked = 1;
      m->prbs_clean = 0;
      m->prbs_ref = hist;
    }
  }
  e->prbs_lock_after = m->prbs_locked;
}

static void back_end_vector(dm_bt_t *m, bt_vec_t *e) {
  const bt_vec_t *prev = vec_at(m, e->number - 1);
  const bt_vec_t *next = vec_at(m, e->number + 1);
  const bt_cfg_t *cfg = &e->cfg;
  const bt_set_t *set = &e->set;
  int lanes = m->lanes;
  int8_t window[DM_BT_LANES_MAX + 64];

  // FFE window, previous 32 and next 32 samples around the vector
  for (int i = 0; i < 32; i++) {
    window[i] = prev ? prev->c[lanes - 32 + i] : 0;
    window[32 + lanes + i] = next ? next->c[i] : 0;
  }
  memcpy(&window[32], e->c, (size_t)lanes);

  int coef[DM_BT_TAPS];
  for (int k = 0; k < DM_BT_TAPS; k++) coef[k] = set->coef[k];
  for (int p = 0; p < lanes; p++) {
    const int8_t *base = &window[32 + p + set->cursor];
    int32_t sum = 0;
    for (int k = 0; k < DM_BT_TAPS; k++) sum += coef[k] * base[-k];
    e->y[p] = (int16_t)dm_bt_ffe_round(sum);
  }

  // slicer
  int lo = cfg->thr[0], mid = cfg->thr[1], hi = cfg->thr[2];
  if (cfg->thr_derived) dm_bt_derived_thresholds(cfg->scale, &lo, &mid, &hi);
  for (int p = 0; p < lanes; p++) {
    int rel;
    e->slicer_sym[p] = (uint8_t)dm_bt_slice(e->y[p], lo, mid, hi, cfg->margin, &rel);
    e->slicer_rel[p] = (uint8_t)rel;
  }

  e->computed = 1;
}

// -----------------------------------------------------------------------------
// MLSE, path select and decoder of one vector
// -----------------------------------------------------------------------------
static void mlse_vector(dm_bt_t *m, bt_vec_t *e, const bt_vec_t *prev, const bt_vec_t *next) {
  const int16_t *table = m->table_hist[(e->number + DM_BT_AT_FFE_OUT) & HIST_MASK];
  int lanes = m->lanes;
  e->mlse_merges = 0;
  for (int b = 0; b < lanes / MLSE_BLOCK; b++) {
    int16_t y[MLSE_STEPS];
    for (int j = 0; j < MLSE_STEPS; j++) {
      int q = MLSE_BLOCK * b - MLSE_WARMUP + j;
      y[j] = q < 0 ? prev->y[q + lanes] : q >= lanes ? next->y[q - lanes] : e->y[q];
    }
    int merge;
    uint8_t *sym = &e->mlse_sym[MLSE_BLOCK * b];
    uint8_t *rel = &e->mlse_rel[MLSE_BLOCK * b];
    if (m->states == 8)
      dm_bt_mlse8_block(y, table, e->cfg.mlse_shift, e->cfg.mlse_margin, sym, rel, &merge);
    else
      dm_bt_mlse_block(y, table, e->cfg.mlse_shift, e->cfg.mlse_margin, sym, rel, &merge);
    e->mlse_merges += merge;
  }
  e->mlse_ran = 1;
}

// Runs in cycle v + 10. The rst_n condition is checked here up to this cycle
// only, because a later rst_n keeps vector v from the late tap anyway.
static void decide_vector(dm_bt_t *m, int64_t v) {
  bt_vec_t *e = vec_at(m, v);
  if (!e || !e->computed || e->decoded) return;
  const bt_vec_t *prev = vec_at(m, v - 1);
  const bt_vec_t *next = vec_at(m, v + 1);
  const bt_cfg_t *cfg = &e->cfg;
  int lanes = m->lanes;

  int enabled = 1;
  for (int c = 8; c <= AT_MLSE_DECIDE; c++) enabled &= m->enable_hist[(v + c) & HIST_MASK];
  int inputs = prev && next && bt_valid_at(m, v - 1, DM_BT_AT_FFE_OUT) &&
               bt_valid_at(m, v, DM_BT_AT_FFE_OUT) && bt_valid_at(m, v + 1, DM_BT_AT_FFE_OUT) &&
               last_low_at(m, v + AT_MLSE_DECIDE) < v - 1;
  if (enabled && inputs) mlse_vector(m, e, prev, next);

  // path select, from the sequencer's request of cycle v - 1 while it runs
  int path = m->path_hist[(v - 1) & HIST_MASK];
  e->mlse = (path < 0 ? cfg->path_mlse : path) && e->mlse_ran;
  memcpy(e->sym, e->mlse ? e->mlse_sym : e->slicer_sym, (size_t)lanes);
  memcpy(e->rel, e->mlse ? e->mlse_rel : e->slicer_rel, (size_t)lanes);

  // decoder, carrying from vector v - 1 unless rst_n was low in its cycle
  int carry_sym = 0, carry_rel = 1;
  if (prev && prev->decoded && m->last_low[(v - 1) & CYC_MASK] != v - 1) {
    carry_sym = prev->carry_sym;
    carry_rel = prev->carry_rel;
  }
  memset(e->tdata, 0, sizeof(e->tdata));
  memset(e->rel_words, 0, sizeof(e->rel_words));
  for (int p = 0; p < lanes; p++) {
    int s = e->sym[p];
    int r = e->rel[p];
    int g = cfg->precode ? (s + carry_sym) & 3 : s;
    int rr = cfg->precode ? (r && carry_rel) : r;
    carry_sym = s;
    carry_rel = r;
    e->tdata[(2 * p) >> 5] |= (uint32_t)dm_bt_gray(g) << ((2 * p) & 31);
    e->rel_words[p >> 5] |= (uint32_t)rr << (p & 31);
  }
  e->carry_sym = carry_sym;
  e->carry_rel = carry_rel;
  e->decoded = 1;
}

// MLSE of vector v decided, from the rst_n history known so far
static int mlse_decided(const dm_bt_t *m, const bt_vec_t *e) {
  if (!e || !e->mlse_ran) return 0;
  int64_t last = e->number + DM_BT_AT_MLSE_OUT - 1;
  return last_low_at(m, last < m->cycle ? last : m->cycle) < e->number - 1;
}

// -----------------------------------------------------------------------------
// Coefficient banks
// -----------------------------------------------------------------------------
static void bank_write(bt_set_t *s, int index, int data) {
  if (index == DM_BT_CURSOR_INDEX) s->cursor = data & 31;
  else if (index >= 0 && index < DM_BT_TAPS) s->coef[index] = (int16_t)bt_sext((uint32_t)data, 10);
}

void bt_shadow_write(dm_bt_t *m, int index, int data) { bank_write(&m->shadow, index, data); }

void dm_bt_host_port(dm_bt_t *m, int wr_shadow, int wr_staging, int wr_index,
                     int wr_data, int commit, int publish, int owner_wr,
                     int owner_req) {
  if (wr_shadow) bank_write(&m->shadow, wr_index, wr_data);
  if (wr_staging) bank_write(&m->staging, wr_index, wr_data);
  if (commit && m->rst_n) {
    m->req[DM_BT_SRC_HOST] = 1;
    m->last_commit_req = m->cycle;
  }
  if (publish && m->rst_n) m->publish_req = 1;
  if (owner_wr) m->owner_reg = owner_req & 1;
}

void dm_bt_host_index(dm_bt_t *m, int publish_index, int preset_sel) {
  m->publish_index = publish_index & (PRESETS - 1);
  m->preset_sel = preset_sel & (PRESETS - 1);
}

void dm_bt_seq_port(dm_bt_t *m, int seq_index, int seq_hold) {
  m->seq_index = seq_index & (PRESETS - 1);
  m->seq_hold = seq_hold != 0;
}

void dm_bt_coef_port(dm_bt_t *m, int adapt_wr, int adapt_index, int adapt_data,
                     int adapt_commit, int adapt_enable, int seq_preset,
                     int seq_shadow) {
  int adapt_owner = m->owner_eff == 1;
  m->loop.external = 1;
  m->adapt_enable = adapt_enable != 0;
  int wr_ok = adapt_owner && (adapt_enable || (m->options & DM_BT_OPT_ADAPT_WR_FREE));
  if (adapt_wr && wr_ok) bank_write(&m->shadow, adapt_index, adapt_data);
  if (!m->rst_n) return;
  if (adapt_commit && adapt_owner && adapt_enable) m->req[DM_BT_SRC_ADAPT] = 1;
  if (seq_preset) m->req[DM_BT_SRC_SEQ_PRESET] = 1;
  if (seq_shadow) m->req[DM_BT_SRC_SEQ_SHADOW] = 1;
  if (adapt_commit || seq_preset || seq_shadow) m->last_commit_req = m->cycle;
}

// Arbitration at the clock edge ending the current cycle. The winner applies
// to vector cycle + 2, and a loser waits for the next edge.
static void coef_edge(dm_bt_t *m) {
  m->took_last = 0;

  // a host commit strobe is dropped while the sequencer holds the bank
  if (m->seq_hold) m->req[DM_BT_SRC_HOST] = 0;
  for (int s = 1; s <= 4; s++) {
    m->pend[s] |= m->req[s];
    m->req[s] = 0;
  }

  // an adaptation commit needs the sequencer's consent when it takes effect
  if (!m->adapt_enable) m->pend[DM_BT_SRC_ADAPT] = 0;
  // a write in this cycle lands at the same edge as the copy, so it misses it
  if (m->pend[DM_BT_SRC_SEQ_PRESET]) {
    m->active = m->preset[m->seq_index];
    m->last_src = DM_BT_SRC_SEQ_PRESET;
    memset(m->pend, 0, sizeof(m->pend));
    m->took_last = 1;
  } else {
    for (int s = 2; s <= 4; s++) {
      if (!m->pend[s]) continue;
      m->active = (m->options & DM_BT_OPT_COPY_SAME_CYCLE) ? m->shadow : m->shadow_start;
      m->last_src = s;
      m->pend[s] = 0;
      m->took_last = 1;
      break;
    }
  }
  if (m->took_last) m->commit_count = (m->commit_count + 1) & 0xFFFF;
  if (m->publish_req) m->preset[m->publish_index] = m->staging_start;
  m->publish_req = 0;
  m->publish_index = 0;
  m->seq_index = 0;
}

int dm_bt_bank(const dm_bt_t *m, int bank, int16_t *coef) {
  const bt_set_t *s = bank == 0 ? &m->active : bank == 1 ? &m->shadow
                    : bank == 2 ? &m->staging
                    : bank == 3 ? &m->preset[m->preset_sel]
                    : &m->preset[(bank - DM_BT_BANK_PRESET(0)) & (PRESETS - 1)];
  if (coef) memcpy(coef, s->coef, sizeof(s->coef));
  return s->cursor;
}

int dm_bt_owner(const dm_bt_t *m) { return m->owner_eff; }

int dm_bt_pending(const dm_bt_t *m) {
  return (image_now(m)->status & DM_STATUS_COMMIT_PENDING) != 0;
}

int dm_bt_last_source(const dm_bt_t *m) { return m->last_src; }

int dm_bt_commit_count(const dm_bt_t *m) { return m->commit_count; }

// -----------------------------------------------------------------------------
// Cycle protocol
// -----------------------------------------------------------------------------
void dm_bt_begin(dm_bt_t *m, int rst_n, int presetn) {
  m->cycle++;
  m->rst_n = rst_n != 0;
  m->presetn = presetn != 0;
  m->sampled = 0;
  int64_t prev_low = m->cycle ? m->last_low[(m->cycle - 1) & CYC_MASK] : -1;
  m->last_low[m->cycle & CYC_MASK] = m->rst_n ? prev_low : m->cycle;

  // rst_n drops every commit still waiting for its vector
  if (!m->rst_n) memset(m->pend, 0, sizeof(m->pend));
  m->owner_eff = m->owner_reg;
  m->shadow_start = m->shadow;
  m->staging_start = m->staging;
  m->adapt_enable = 0;
  bt_loops_begin(m);

  // loss of signal for the vector at the accumulator now
  int64_t v = m->cycle - LOS_AT;
  if (!m->rst_n) {
    m->los_decided = 1;
    m->los_sum = 0;
    m->los_count = 0;
    m->los_low_run = 0;
    m->los_high_run = 0;
    for (int i = 0; i < LINE_RING; i++) m->los_line[i] = 1;
  } else if (bt_valid_at(m, v, LOS_AT)) {
    bt_vec_t *e = vec_at(m, v);
    if (e) los_vector(m, e);
  }

  // a window decided by vector v shows in cycle v + 9
  m->los_line[(m->cycle + LOS_LAG) & LINE_MASK] = m->los_decided;
  m->los = m->rst_n ? m->los_line[m->cycle & LINE_MASK] : 1;

  // the lane's view of the enables and writing state
  uint32_t ctrl = (m->options & DM_BT_OPT_STREAM_LATE) ? m->ctrl_seen_prev : m->ctrl_seen;
  m->writing = m->rst_n && (ctrl & DM_CTRL_LANE_EN) && (ctrl & DM_CTRL_OUT_EN) &&
               (m->writing_prev || m->fifo_count == 0);

  // MLSE enable and level table of this cycle, then the vector they complete
  bt_level_table(m, m->table_hist[m->cycle & HIST_MASK]);
  decide_vector(m, m->cycle - AT_MLSE_DECIDE);

  image_capture(m);
  bt_tical_begin(m);
  bt_monitor_begin(m);
  m->irq_events = 0;
  m->irq_clear = 0;
}

void dm_bt_sample(dm_bt_t *m, const int8_t *sample) {
  int64_t v = m->cycle;
  bt_vec_t *e = &m->vec[v & VEC_MASK];
  memset(e, 0, sizeof(*e));
  e->number = v;
  if (sample && m->rst_n) memcpy(e->raw, sample, (size_t)m->lanes);
  e->cfg = m->cfg_ring[v & 3];
  e->set = m->set_ring[v & 3];
  m->sampled = 1;
  if (m->rst_n) ingress_vector(m, e);
  bt_loops_sample(m);

  bt_vec_t *prev = vec_at(m, v - 1);
  if (prev && m->last_low[(v - 1) & CYC_MASK] != v - 1 && !prev->computed)
    back_end_vector(m, prev);
}

// Stream, counters and interrupts at the edge ending the current cycle
static void stream_edge(dm_bt_t *m, int tready) {
  int accept = m->fifo_count > 0 && tready;
  if (!m->rst_n) {
    m->fifo_count = 0;
    m->gap_pending = 1;
    m->writing_prev = 0;
    m->out_drops = 0;
    return;
  }
  if (m->writing && !m->writing_prev) m->gap_pending = 1;
  if (accept) {
    m->fifo_head = (m->fifo_head + 1) % FIFO_BEATS;
    m->fifo_count--;
  }
  int64_t v = m->cycle - DM_BT_AT_DECODER;
  if (m->writing && bt_valid_at(m, v, DM_BT_AT_DECODER)) {
    const bt_vec_t *e = vec_at(m, v);
    if (e && m->fifo_count < FIFO_BEATS) {
      bt_beat_t *b = &m->fifo[(m->fifo_head + m->fifo_count) % FIFO_BEATS];
      uint32_t ctrl = (m->options & DM_BT_OPT_STREAM_LATE) ? m->ctrl_seen_prev : m->ctrl_seen;
      int lock = m->loop.active ? m->loop.locked
                                : (ctrl & DM_CTRL_LANE_EN) && (ctrl & DM_CTRL_HOST_LOCK);
      b->vector = v;
      b->status = (lock ? DM_BT_BEAT_LOCK : 0) | (e->mlse ? DM_BT_BEAT_MLSE : 0) |
                  (m->gap_pending ? DM_BT_BEAT_GAP : 0);
      memcpy(b->tdata, e->tdata, sizeof(b->tdata));
      memset(b->tuser, 0, sizeof(b->tuser));
      for (int w = 0; w < (m->lanes + 31) / 32; w++) b->tuser[w] = lock ? e->rel_words[w] : 0;
      for (int i = 0; i < 3; i++)
        if (b->status >> i & 1) b->tuser[(m->lanes + i) >> 5] |= 1u << ((m->lanes + i) & 31);
      m->fifo_count++;
      m->gap_pending = 0;
    } else if (e) {
      if (m->out_drops != 0xFFFFFFFFu) m->out_drops++;
      m->irq_events |= DM_IRQ_OUT_DROP;
      m->gap_pending = 1;
    }
  }
  if (m->drop_clear_now) m->out_drops = 0;
  m->writing_prev = m->writing;
}

// The checker judges vector v at the edge ending cycle v + 62. Its lock shows
// from cycle v + 66 and its counts from cycle v + 67.
static void prbs_edge(dm_bt_t *m) {
  if (!m->rst_n) {
    prbs_reset(m);
    m->prbs_errors = 0;
    m->prbs_beats = 0;
    m->prbs_lock_reg = 0;
    memset(m->lock_line_valid, 0, sizeof(m->lock_line_valid));
    memset(m->count_line_valid, 0, sizeof(m->count_line_valid));
    return;
  }
  int64_t v = m->cycle - DM_BT_AT_DECODER;
  if (bt_valid_at(m, v, DM_BT_AT_DECODER)) {
    bt_vec_t *e = vec_at(m, v);
    if (e && e->decoded) {
      prbs_vector(m, e);
      int lock_slot = (int)((m->cycle + PRBS_LOCK_LAG) & LINE_MASK);
      int count_slot = (int)((m->cycle + PRBS_COUNT_LAG) & LINE_MASK);
      m->lock_line_valid[lock_slot] = 1;
      m->lock_line[lock_slot] = e->prbs_lock_after;
      m->count_line_valid[count_slot] = e->prbs_counted;
      m->count_line_errors[count_slot] = e->prbs_errors;
    }
  }

  // results due in the next cycle
  int slot = (int)((m->cycle + 1) & LINE_MASK);
  if (m->lock_line_valid[slot]) m->prbs_lock_reg = m->lock_line[slot];
  if (m->count_line_valid[slot]) {
    uint64_t sum = (uint64_t)m->prbs_errors + m->count_line_errors[slot];
    m->prbs_errors = sum > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)sum;
    if (m->prbs_beats != 0xFFFFFFFFu) m->prbs_beats++;
  }
  m->lock_line_valid[slot] = 0;
  m->count_line_valid[slot] = 0;

  if (m->prbs_clear_now) {
    m->prbs_errors = 0;
    m->prbs_beats = 0;
  }
}

// Vector v counts at the edge ending cycle v + 59
static void mlse_count_edge(dm_bt_t *m) {
  if (!m->rst_n || m->mlse_clear_req) {
    m->mlse_merges = 0;
    m->mlse_vectors = 0;
    m->mlse_clear_req = 0;
    return;
  }
  const bt_vec_t *e = vec_at(m, m->cycle - DM_BT_AT_MLSE_OUT);
  if (!mlse_decided(m, e)) return;
  uint64_t sum = (uint64_t)m->mlse_merges + (uint32_t)e->mlse_merges;
  m->mlse_merges = sum > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)sum;
  if (m->mlse_vectors != 0xFFFFFFFFu) m->mlse_vectors++;
}

static const bt_vec_t *point(const dm_bt_t *m, int d, int64_t *vector);

void dm_bt_end(dm_bt_t *m, int tready) {
  if (!m->sampled) dm_bt_sample(m, NULL);

  // settings for vector cycle + 2, after this cycle's access
  bt_cfg_t *cfg = &m->cfg_ring[(m->cycle + 2) & 3];
  bt_regs_snapshot(m, cfg);

  m->prbs_clear_now = m->prbs_clear_req;
  m->drop_clear_now = m->drop_clear_req;
  m->prbs_clear_req = 0;
  m->drop_clear_req = 0;

  stream_edge(m, tready);
  prbs_edge(m);
  bt_loops_edge(m);
  if (cfg->follow) cfg->scale = m->loop.scale_acc >> 8;
  coef_edge(m);
  if (m->took_last) m->irq_events |= DM_IRQ_COMMIT_DONE;
  mlse_count_edge(m);
  bt_level_edge(m, point(m, DM_BT_AT_LATE_TAP, NULL));
  bt_tical_edge(m);
  bt_monitor_edge(m);

  // status changes seen in this cycle set their interrupt bits next cycle
  const bt_img_t *now = image_now(m);
  const bt_img_t *before = &m->img[(m->cycle - 1) & IMG_MASK];
  if (before->cycle == m->cycle - 1) {
    uint32_t diff = now->status ^ before->status;
    if (diff & DM_STATUS_LOS) m->irq_events |= DM_IRQ_LOS_CHANGE;
    if (diff & DM_STATUS_PRBS_LOCK) m->irq_events |= DM_IRQ_PRBS_CHANGE;
    if (diff & DM_STATUS_LOCKED) m->irq_events |= DM_IRQ_LOCK_CHANGE;
  }

  // register file edge
  if (!m->presetn) {
    bt_regs_reset(m);
    coef_reset(m);
    bt_level_reset(m);
    bt_regs_snapshot(m, cfg);
    m->irq_status = 0;
    m->prbs_clear_req = 0;
    m->drop_clear_req = 0;

    // pi_code and skew_trim are reset at this edge, ahead of the registers
    // that feed them
    m->pi_hist[(m->cycle + 1) & CYC_MASK] = 0;
    memset(m->trim_hist[(m->cycle + 1) & 3], 0, sizeof(m->trim_hist[0]));
  } else {
    m->irq_status = (m->irq_status & ~m->irq_clear) | m->irq_events;
  }
  m->ctrl_seen_prev = m->ctrl_seen;
  m->ctrl_seen = m->ctrl;
  m->mlse_ctrl_seen = m->mlse_ctrl;
  m->level_ctrl_seen = m->level_ctrl;
  m->prbs_cfg_seen = m->prbs_cfg;
  m->set_ring[(m->cycle + 2) & 3] = m->active;

  // register outputs follow two cycles after a write
  bt_loops_after(m);
  for (int s = 0; s < DM_BT_SLICES; s++)
    m->trim_hist[(m->cycle + 2) & 3][s] = (int8_t)bt_sext(m->skew[s], 6);

  // calibration takes over the corrections and trims while enabled
  bt_tical_after(m, cfg);
  bt_monitor_after(m);
}

// -----------------------------------------------------------------------------
// Observation points
// -----------------------------------------------------------------------------
static const bt_vec_t *point(const dm_bt_t *m, int d, int64_t *vector) {
  int64_t v = m->cycle - d;
  if (!bt_valid_at(m, v, d)) return NULL;
  const bt_vec_t *e = vec_at(m, v);
  if (!e || !e->computed) return NULL;
  if (d >= DM_BT_AT_LATE_TAP && !e->decoded) return NULL;
  if (vector) *vector = v;
  return e;
}

const bt_vec_t *bt_point(const dm_bt_t *m, int d) { return point(m, d, NULL); }

const bt_vec_t *bt_vector(const dm_bt_t *m, int64_t v) { return vec_at(m, v); }

int dm_bt_ffe_out(const dm_bt_t *m, int64_t *vector, int16_t *y) {
  const bt_vec_t *e = point(m, DM_BT_AT_FFE_OUT, vector);
  if (!e) return 0;
  if (y) memcpy(y, e->y, sizeof(int16_t) * (size_t)m->lanes);
  return 1;
}

int dm_bt_early_tap(const dm_bt_t *m, int64_t *vector, int16_t *y,
                    uint8_t *sym, uint8_t *rel) {
  const bt_vec_t *e = point(m, DM_BT_AT_EARLY_TAP, vector);
  if (!e) return 0;
  if (y) memcpy(y, e->y, sizeof(int16_t) * (size_t)m->lanes);
  if (sym) memcpy(sym, e->slicer_sym, (size_t)m->lanes);
  if (rel) memcpy(rel, e->slicer_rel, (size_t)m->lanes);
  return 1;
}

int dm_bt_mlse_out(const dm_bt_t *m, int64_t *vector, uint8_t *sym, uint8_t *rel) {
  int64_t v = m->cycle - DM_BT_AT_MLSE_OUT;
  const bt_vec_t *e = vec_at(m, v);
  if (!mlse_decided(m, e)) return 0;
  if (vector) *vector = v;
  if (sym) memcpy(sym, e->mlse_sym, (size_t)m->lanes);
  if (rel) memcpy(rel, e->mlse_rel, (size_t)m->lanes);
  return 1;
}

int dm_bt_late_tap(const dm_bt_t *m, int64_t *vector, int16_t *y,
                   uint8_t *sym, uint8_t *rel, int *mlse) {
  const bt_vec_t *e = point(m, DM_BT_AT_LATE_TAP, vector);
  if (!e) return 0;
  if (y) memcpy(y, e->y, sizeof(int16_t) * (size_t)m->lanes);
  if (sym) memcpy(sym, e->sym, (size_t)m->lanes);
  if (rel) memcpy(rel, e->rel, (size_t)m->lanes);
  if (mlse) *mlse = e->mlse;
  return 1;
}

// -----------------------------------------------------------------------------
// Per-vector results
// -----------------------------------------------------------------------------
static const bt_vec_t *result(const dm_bt_t *m, int64_t v) {
  const bt_vec_t *e = vec_at(m, v);
  if (!e || !e->computed) return NULL;
  if (last_low_at(m, v + DM_BT_AT_INGRESS - 1) >= v) return NULL;
  return e;
}

int dm_bt_vector_y(const dm_bt_t *m, int64_t v, int16_t *y) {
  const bt_vec_t *e = result(m, v);
  if (!e) return 0;
  memcpy(y, e->y, sizeof(int16_t) * (size_t)m->lanes);
  return 1;
}

int dm_bt_vector_decision(const dm_bt_t *m, int64_t v, uint8_t *sym,
                          uint8_t *rel) {
  const bt_vec_t *e = result(m, v);
  if (!e || !e->decoded) return 0;
  if (sym) memcpy(sym, e->sym, (size_t)m->lanes);
  if (rel) memcpy(rel, e->rel, (size_t)m->lanes);
  return 1;
}

int dm_bt_vector_beat(const dm_bt_t *m, int64_t v, uint32_t *tdata,
                      uint32_t *rel, int *mlse) {
  const bt_vec_t *e = result(m, v);
  if (!e || !e->decoded) return 0;
  if (tdata) memcpy(tdata, e->tdata, sizeof(e->tdata));
  if (rel) memcpy(rel, e->rel_words, sizeof(e->rel_words));
  if (mlse) *mlse = e->mlse;
  return 1;
}

int dm_bt_vector_mlse(const dm_bt_t *m, int64_t v, uint8_t *sym, uint8_t *rel,
                      int *merge_events) {
  const bt_vec_t *e = vec_at(m, v);
  if (!mlse_decided(m, e)) return 0;
  if (sym) memcpy(sym, e->mlse_sym, (size_t)m->lanes);
  if (rel) memcpy(rel, e->mlse_rel, (size_t)m->lanes);
  if (merge_events) *merge_events = e->mlse_merges;
  return 1;
}

int dm_bt_vector_ingress(const dm_bt_t *m, int64_t v, int8_t *c) {
  const bt_vec_t *e = vec_at(m, v);
  if (!e || v > m->cycle || m->last_low[v & CYC_MASK] == v) {
    if (c) memset(c, 0, (size_t)m->lanes);
    return 0;
  }
  if (c) memcpy(c, e->c, (size_t)m->lanes);
  return 1;
}

// -----------------------------------------------------------------------------
// Output stream and status
// -----------------------------------------------------------------------------
int dm_bt_port(const dm_bt_t *m, int64_t *vector, int *status, uint32_t *tdata,
               uint32_t *tuser) {
  // tvalid is low from the first cycle of rst_n, and no beat is accepted
  if (!m->rst_n || m->fifo_count == 0) return 0;
  const bt_beat_t *b = &m->fifo[m->fifo_head];
  if (vector) *vector = b->vector;
  if (status) *status = b->status;
  if (tdata) memcpy(tdata, b->tdata, sizeof(b->tdata));
  if (tuser) memcpy(tuser, b->tuser, sizeof(b->tuser));
  return 1;
}

int dm_bt_occupancy(const dm_bt_t *m) { return m->fifo_count; }

int dm_bt_out_active(const dm_bt_t *m) { return m->writing; }

uint32_t dm_bt_out_drops(const dm_bt_t *m) { return m->out_drops; }

int dm_bt_los(const dm_bt_t *m) { return m->los; }

int dm_bt_prbs_locked(const dm_bt_t *m) { return m->prbs_lock_reg; }

uint32_t dm_bt_prbs_errors(const dm_bt_t *m) { return m->prbs_errors; }

uint32_t dm_bt_prbs_beats(const dm_bt_t *m) { return m->prbs_beats; }

uint32_t dm_bt_mlse_merges(const dm_bt_t *m) { return m->mlse_merges; }

uint32_t dm_bt_mlse_vectors(const dm_bt_t *m) { return m->mlse_vectors; }

int dm_bt_pi_code(const dm_bt_t *m) { return m->pi_hist[m->cycle & CYC_MASK]; }

int dm_bt_skew_trim(const dm_bt_t *m, int slice) {
  return m->trim_hist[m->cycle & 3][slice & 31];
}

// irq after the edge ending the cycle of im, cleared by presetn at that edge
static int irq_after(const bt_img_t *im) {
  return im->presetn && (im->irq_status & im->irq_enable) != 0;
}

int dm_bt_irq(const dm_bt_t *m, int *known) {
  int value = irq_after(&m->img[(m->cycle - 1) & IMG_MASK]);
  if (known) {
    *known = 1;
    for (int i = 2; i <= DM_BT_READ_LAG + 1; i++)
      if (irq_after(&m->img[(m->cycle - i) & IMG_MASK]) != value) *known = 0;
  }
  return value;
}
