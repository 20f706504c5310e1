// =============================================================================
// dm_bt_loops.c : clock recovery, adaptation and link sequencer
// =============================================================================
#include "dm_bt_int.h"

#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Arithmetic kernels
// -----------------------------------------------------------------------------
static int64_t clamp64(int64_t value, int64_t lo, int64_t hi) {
  return value < lo ? lo : (value > hi ? hi : value);
}

static int sign_of(int64_t value) { return value > 0 ? 1 : (value < 0 ? -1 : 0); }

static int level_of(int symbol) { return 2 * (symbol & 3) - 3; }

int64_t dm_bt_round_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

int64_t dm_bt_cdr_detect(const int16_t *y, const uint8_t *sym, int lanes,
                         const int16_t *table, int scale, int carry[3], int offset) {
  int64_t sum = 0;
  int y_prev = carry[0], d_prev = carry[1], sym_prev = carry[2];
  for (int p = 0; p < lanes; p++) {
    int d = table ? table[4 * (sym[p] & 3) + sym_prev] : scale * level_of(sym[p]);
    sum += (int64_t)y[p] * d_prev - (int64_t)y_prev * d;
    y_prev = y[p];
    d_prev = d;
    sym_prev = sym[p] & 3;
  }
  carry[0] = y_prev;
  carry[1] = d_prev;
  carry[2] = sym_prev;
  return dm_bt_round_shift(sum, CDR_DET_SHIFT) + offset;
}

int64_t dm_bt_cdr_detect_wide(const int16_t *y, const uint8_t *sym, int lanes,
                              const int16_t *table, int scale, int carry[4], int offset) {
  int64_t sum = 0;
  int y_prev = carry[0], d_prev = carry[1], sym_prev = carry[2], sym_before = carry[3];
  for (int p = 0; p < lanes; p++) {
    int a = sym[p] & 3;
    int d = table ? table[16 * a + 4 * sym_prev + sym_before] : scale * level_of(a);
    sum += (int64_t)y[p] * d_prev - (int64_t)y_prev * d;
    y_prev = y[p];
    d_prev = d;
    sym_before = sym_prev;
    sym_prev = a;
  }
  carry[0] = y_prev;
  carry[1] = d_prev;
  carry[2] = sym_prev;
  carry[3] = sym_before;
  return dm_bt_round_shift(sum, CDR_DET_SHIFT) + offset;
}

void dm_bt_cdr_update(int64_t sum, int kp, int ki, int period, int max_step, int *freq,
                      int32_t *phase) {
  int64_t proportional = dm_bt_round_shift(sum, kp);
  int64_t integral = dm_bt_round_shift(sum, ki);
  int64_t limit = 4096 * (int64_t)max_step;
  *freq = (int)clamp64(*freq + integral, -32768, 32767);
  int64_t step = clamp64(proportional + (int64_t)period * *freq, -limit, limit);
  *phase = (int32_t)((*phase + step) & 0x7FFFF);
}

// Bins 0, +1, -1, +2, -2 ... steps. The preset saturates to the width of F.
int dm_bt_freq_preset(int bin, int step) {
  int64_t size = (int64_t)((bin + 1) / 2) * step;
  return (int)clamp64(bin & 1 ? size : -size, -32768, 32767);
}

int dm_bt_adapt_target(int scale, int alpha, int sym, int sym_prev) {
  int64_t level = 256 * level_of(sym) + (int64_t)alpha * level_of(sym_prev);
  return (int)dm_bt_round_shift(scale * level, 8);
}

int dm_bt_adapt_target_beta(int scale, int alpha, int beta, int sym, int sym_prev,
                            int sym_prev2) {
  int64_t level = 256 * level_of(sym) + (int64_t)alpha * level_of(sym_prev) +
                  (int64_t)beta * level_of(sym_prev2);
  return (int)dm_bt_round_shift(scale * level, 8);
}

int32_t dm_bt_adapt_step(int32_t acc, int sign, int sample, int mu) {
  int64_t next = acc - (int64_t)sign * sample * ((int64_t)1 << (16 - mu));
  return (int32_t)clamp64(next, -(1 << 25), (1 << 25) - 1);
}

int dm_bt_adapt_coef(int32_t acc) {
  return (int)clamp64(dm_bt_round_shift(acc, 16), -512, 511);
}

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
void bt_loops_regs_reset(dm_bt_t *m) {
  bt_loop_regs_t *r = &m->loop.reg;
  r->cdr_ctrl = DM_CDR_CTRL_RESET;
  r->cdr_gain = DM_CDR_GAIN_RESET;
  r->cdr_offset = DM_CDR_OFFSET_RESET;
  r->adapt_ctrl = DM_ADAPT_CTRL_RESET;
  r->adapt_init = DM_ADAPT_INIT_RESET;
  r->seq_ctrl = DM_SEQ_CTRL_RESET;
  r->seq_lock = DM_SEQ_LOCK_RESET;
  r->seq_freq = DM_SEQ_FREQ_RESET;
  r->seq_time = DM_SEQ_TIME_RESET;
  r->seq_limit = DM_SEQ_LIMIT_RESET;
  r->seq_rank = DM_SEQ_RANK_RESET;
  r->seq_early = DM_SEQ_EARLY_RESET;
  r->pi_manual = DM_PI_MANUAL_RESET;
  m->loop.relock_cmd = 0;
}

static uint32_t bytes_of(uint32_t strb) {
  uint32_t bytes = 0;
  for (int i = 0; i < 4; i++)
    if (strb >> i & 1) bytes |= 0xFFu << (8 * i);
  return bytes;
}

static uint32_t merge(uint32_t old, uint32_t wdata, uint32_t strb, uint32_t mask) {
  uint32_t bytes = bytes_of(strb);
  return ((old & ~bytes) | (wdata & bytes)) & mask;
}

uint32_t bt_loops_read(const dm_bt_t *m, uint32_t addr) {
  const bt_loop_regs_t *r = &m->loop.reg;
  switch (addr) {
    case DM_CDR_CTRL:   return r->cdr_ctrl;
    case DM_CDR_GAIN:   return r->cdr_gain;
    case DM_CDR_OFFSET: return r->cdr_offset;
    case DM_ADAPT_CTRL: return r->adapt_ctrl;
    case DM_ADAPT_INIT: return r->adapt_init;
    case DM_SEQ_CTRL:   return r->seq_ctrl;
    case DM_SEQ_LOCK:   return r->seq_lock;
    case DM_SEQ_FREQ:   return r->seq_freq;
    case DM_SEQ_TIME:   return r->seq_time;
    case DM_SEQ_LIMIT:  return r->seq_limit;
    case DM_SEQ_RANK:   return r->seq_rank;
    case DM_SEQ_EARLY:  return r->seq_early;
    default:            return 0;
  }
}

// Returns 0, or 1 for an address that is not a writable loop register
int bt_loops_write(dm_bt_t *m, uint32_t addr, uint32_t wdata, uint32_t strb) {
  bt_loop_regs_t *r = &m->loop.reg;
  switch (addr) {
    case DM_CDR_CTRL:   r->cdr_ctrl = merge(r->cdr_ctrl, wdata, strb, DM_CDR_CTRL_MASK); break;
    case DM_CDR_GAIN:   r->cdr_gain = merge(r->cdr_gain, wdata, strb, DM_CDR_GAIN_MASK); break;
    case DM_CDR_OFFSET: r->cdr_offset = merge(r->cdr_offset, wdata, strb, DM_CDR_OFFSET_MASK); break;
    case DM_ADAPT_CTRL: r->adapt_ctrl = merge(r->adapt_ctrl, wdata, strb, DM_ADAPT_CTRL_MASK); break;
    case DM_ADAPT_INIT:
      r->adapt_init = merge(r->adapt_init, wdata, strb,
                            DM_ADAPT_INIT_MASK | (m->states == 8 ? BT_BETA_MASK : 0));
      break;
    case DM_SEQ_CTRL:   r->seq_ctrl = merge(r->seq_ctrl, wdata, strb, DM_SEQ_CTRL_MASK); break;
    case DM_SEQ_LOCK:   r->seq_lock = merge(r->seq_lock, wdata, strb, BT_SEQ_LOCK_MASK); break;
    case DM_SEQ_FREQ:   r->seq_freq = merge(r->seq_freq, wdata, strb, BT_SEQ_FREQ_MASK); break;
    case DM_SEQ_TIME:   r->seq_time = merge(r->seq_time, wdata, strb, BT_SEQ_TIME_MASK); break;
    case DM_SEQ_LIMIT:  r->seq_limit = merge(r->seq_limit, wdata, strb, DM_SEQ_LIMIT_MASK); break;
    case DM_SEQ_RANK:   r->seq_rank = merge(r->seq_rank, wdata, strb, DM_SEQ_RANK_MASK); break;
    case DM_SEQ_EARLY:  r->seq_early = merge(r->seq_early, wdata, strb, DM_SEQ_EARLY_MASK); break;
    case DM_SEQ_CMD:
      if (wdata & bytes_of(strb) & DM_SEQ_CMD_RELOCK) m->loop.relock_cmd = 1;
      break;
    default:
      return 1;
  }
  return 0;
}

void bt_loops_image(const dm_bt_t *m, bt_img_t *im) {
  const bt_loops_t *l = &m->loop;
  im->cdr_freq = (uint32_t)l->freq & 0xFFFFu;
  im->cdr_phase = (uint32_t)l->phase;
  im->adapt_target = (uint32_t)(l->scale_acc >> 8) | (uint32_t)(l->alpha_acc >> 8) << 16 |
                     ((uint32_t)(l->beta_acc >> 8) & 0xFFu) << BT_BETA_LSB;
  im->adapt_updates = l->updates;
  uint32_t order = 0;
  for (int i = 0; i < PRESETS; i++) order |= (uint32_t)l->order[i] << (2 * i);
  im->seq_status = (uint32_t)l->state | (uint32_t)l->cause << DM_SEQ_STATUS_CAUSE_LSB |
                   (uint32_t)l->bin << DM_SEQ_STATUS_BIN_LSB |
                   (uint32_t)l->preset_used << DM_SEQ_STATUS_PRESET_LSB |
                   (uint32_t)l->last << DM_SEQ_STATUS_LAST_LSB |
                   (l->last_valid ? DM_SEQ_STATUS_LAST_VALID : 0) |
                   order << DM_SEQ_STATUS_ORDER_LSB;
  im->seq_score[0] = (uint32_t)l->score[0] | (uint32_t)l->score[1] << DM_SEQ_SCORE_HI_LSB;
  im->seq_score[1] = (uint32_t)l->score[2] | (uint32_t)l->score[3] << DM_SEQ_SCORE_HI_LSB;
  im->seq_relocks = l->relocks;
  im->seq_lock_time = l->lock_time;
}

// -----------------------------------------------------------------------------
// Life cycle
// -----------------------------------------------------------------------------
// The model starts as in the first cycle after rst_n, with u and m at 0 and a
// reload pulse pending.
void bt_loops_create(dm_bt_t *m) {
  bt_loops_t *l = &m->loop;
  memset(l, 0, sizeof(*l));
  bt_loops_regs_reset(m);
  l->seen = l->reg;
  l->adapt_ctrl_prev = l->reg.adapt_ctrl;
  l->state = DM_STATE_DISABLED;
  l->scale_acc = 256 * BT_FIELD(l->reg.adapt_init, BT_INIT_SCALE);
  l->track_acc = l->scale_acc;
  l->position = 1;
  l->last_reload = -1000;
  for (int i = 0; i < HIST_RING; i++) m->path_hist[i] = -1;
}

// -----------------------------------------------------------------------------
// Signals of the current cycle
// -----------------------------------------------------------------------------
void bt_loops_begin(dm_bt_t *m) {
  bt_loops_t *l = &m->loop;
  int state = l->state;
  int in_mlse = state == DM_STATE_MLSE_ENABLE || (state == DM_STATE_LOCKED && l->via_mlse);

  l->active = state != DM_STATE_DISABLED;
  l->path = (state == DM_STATE_MLSE_ENABLE && l->moved) || (state == DM_STATE_LOCKED && l->via_mlse);
  l->late = l->path;
  l->mlse_mode = l->active ? in_mlse : (m->mlse_ctrl_seen & DM_MLSE_CTRL_ENABLE) != 0;
  l->locked = l->active ? state == DM_STATE_LOCKED
                        : (m->ctrl_seen & DM_CTRL_LANE_EN) && (m->ctrl_seen & DM_CTRL_HOST_LOCK);
  l->allow = state == DM_STATE_DISABLED || state == DM_STATE_TRAIN || state == DM_STATE_MLSE_ENABLE ||
             state == DM_STATE_LOCKED;
  l->hold = state == DM_STATE_WAIT_SIGNAL || state == DM_STATE_RANK || state == DM_STATE_FREQ_SEARCH ||
            state == DM_STATE_PHASE_LOCK || state == DM_STATE_TRAIN;
  m->seq_hold = l->hold;

  // reload pulse: after a commit not made by the engine, at a hand-over to
  // adaptation ownership and in the first cycle after rst_n
  l->reload = (m->rst_n && !l->rst_prev) || (m->owner_eff && !l->owner_prev) ||
              (m->took_last && m->last_src != DM_BT_SRC_ADAPT);
  if (l->reload) l->last_reload = m->cycle;

  m->enable_hist[m->cycle & HIST_MASK] = l->mlse_mode;
  m->path_hist[m->cycle & HIST_MASK] = l->active ? l->path : -1;
}

// Position of every accepted vector for the adaptation window
void bt_loops_sample(dm_bt_t *m) {
  bt_loops_t *l = &m->loop;
  if (!m->rst_n) return;
  l->position_of[m->cycle & LOOP_MASK] = (uint8_t)l->position;
  l->position = l->position + 1 < m->lanes ? l->position + 1 : m->first_position;
}

// -----------------------------------------------------------------------------
// Clock recovery detector and lock test, current cycle
// -----------------------------------------------------------------------------
// Only the selected tap replaces the carried values, so a tap switch starts
// from the other tap's last vector.
// Hold of MLSE enable: the fill and the first 64 cycles after the move
static int bt_cdr_hold(const bt_loops_t *l) {
  return l->state == DM_STATE_MLSE_ENABLE && (!l->moved || l->timer < 64);
}

static int64_t detector(dm_bt_t *m, const bt_vec_t *early, const bt_vec_t *late, int scale) {
  bt_loops_t *l = &m->loop;
  int offset = bt_sext(l->seen.cdr_offset, 16);
  const bt_vec_t *e = l->late ? late : early;
  if (!e) return bt_cdr_hold(l) ? 0 : offset;

  const uint8_t *sym = l->late ? e->sym : e->slicer_sym;
  const int16_t *table = l->late ? m->table_hist[m->cycle & HIST_MASK] : NULL;
  int carry[4] = {l->carry.y, l->carry.d, l->carry.sym, l->carry.sym2};
  int64_t det = m->states == 8
                    ? dm_bt_cdr_detect_wide(e->y, sym, m->lanes, table, scale, carry, offset)
                    : dm_bt_cdr_detect(e->y, sym, m->lanes, table, scale, carry, offset);
  l->carry.y = carry[0];
  l->carry.d = carry[1];
  l->carry.sym = carry[2];
  l->carry.sym2 = carry[3];
  return bt_cdr_hold(l) ? 0 : det;
}

// A position counts when its reliability flag is 0 or its FFE output lies
// more than S - 3S/8 from the target of its decisions, with S and alpha the
// slicer's scale (L with SLICER_CFG.FOLLOW) and 0 on the early tap and L and
// alpha on the late tap. The eight-state build adds beta, 0 on the early tap,
// and takes a[-2] from the previous vector as well.
// The scale and alpha are registered and then the bounds, so the bounds use
// the tap selection and values of two cycles before. The active SLICER_CFG
// reaches the sequencer in the cycle after the apply, which the model has
// already made here.
static int lock_count(dm_bt_t *m, const bt_vec_t *early, const bt_vec_t *late) {
  bt_loops_t *l = &m->loop;
  int wide = m->states == 8;
  int slicer_scale = l->lock_slicer_scale;
  int slicer_follow = l->lock_slicer_follow;
  l->lock_slicer_scale = (int)((m->act_slicer_cfg & DM_SLICER_CFG_SCALE_MASK) >> DM_SLICER_CFG_SCALE_LSB);
  l->lock_slicer_follow = (m->act_slicer_cfg & DM_SLICER_CFG_FOLLOW) != 0;
  if (!m->rst_n) {
    memset(l->lock_target, 0, sizeof(l->lock_target));
    l->lock_limit = 0;
    l->lock_sym = 0;
    l->lock_sym2 = 0;
    l->lock_scale = 0;
    l->lock_alpha = 0;
    l->lock_beta = 0;
    return 0;
  }

  // positions 0 to 31 of the selected tap
  const bt_vec_t *e = l->late ? late : early;
  int count = 0;
  if (e) {
    const uint8_t *rel = l->late ? e->rel : e->slicer_rel;
    const uint8_t *sym = l->late ? e->sym : e->slicer_sym;
    int previous = l->lock_sym, before = l->lock_sym2;
    for (int p = 0; p < 32; p++) {
      int a = sym[p] & 3;
      int index = wide ? 16 * a + 4 * previous + before : 4 * a + previous;
      int error = e->y[p] - l->lock_target[index];
      count += rel[p] == 0 || error > l->lock_limit || error < -l->lock_limit;
      before = previous;
      previous = a;
    }
    l->lock_sym = sym[m->lanes - 1] & 3;
    l->lock_sym2 = sym[m->lanes - 2] & 3;
  }

  // bounds for the next cycle, then the scale, alpha and beta of this one
  int scale = l->lock_scale, alpha = l->lock_alpha, beta = l->lock_beta;
  if (wide) {
    for (int k = 0; k < BT_LEVEL_WIDE_ENTRIES; k++)
      l->lock_target[k] = dm_bt_adapt_target_beta(scale, alpha, beta, k >> 4, (k >> 2) & 3, k & 3);
  } else {
    for (int k = 0; k < 16; k++) l->lock_target[k] = dm_bt_adapt_target(scale, alpha, k >> 2, k & 3);
  }
  l->lock_limit = scale - ((3 * scale) >> 3);
  l->lock_scale = l->late || slicer_follow ? l->scale_acc >> 8 : slicer_scale;
  l->lock_alpha = l->late ? l->alpha_acc >> 8 : 0;
  l->lock_beta = l->late ? l->beta_acc >> 8 : 0;
  return count;
}

// -----------------------------------------------------------------------------
// Adaptation, edge ending the current cycle
// -----------------------------------------------------------------------------
// Window of vector v with the engine's cursor in cycle v + 5, as the FFE sees
// the samples of vectors v - 1 to v + 1
static void adapt_capture(dm_bt_t *m, int64_t v) {
  bt_loops_t *l = &m->loop;
  if (v < 0) return;
  const bt_vec_t *around[3] = {bt_vector(m, v - 1), bt_vector(m, v), bt_vector(m, v + 1)};
  int lanes = m->lanes;
  int base = l->position_of[v & LOOP_MASK] + l->cursor;
  for (int k = 0; k < DM_BT_TAPS; k++) {
    int q = base - k;
    int which = q < 0 ? 0 : (q >= lanes ? 2 : 1);
    int index = q < 0 ? q + lanes : (q >= lanes ? q - lanes : q);
    l->window[v & LOOP_MASK][k] = around[which] ? around[which]->c[index] : 0;
  }
}

// Dither phases, in the order they run. Ramp up follows the low count and
// leads into the high settle.
enum {
  DITHER_IDLE, DITHER_FIRST, DITHER_SETTLE_HIGH, DITHER_COUNT_HIGH, DITHER_RAMP_DOWN,
  DITHER_SETTLE_LOW, DITHER_COUNT_LOW, DITHER_RAMP_UP
};

static int dither_last(int phase) {
  switch (phase) {
    case DITHER_FIRST:       return DITHER_RAMP - 1;
    case DITHER_SETTLE_HIGH:
    case DITHER_SETTLE_LOW:  return DITHER_SETTLE - 1;
    case DITHER_COUNT_HIGH:
    case DITHER_COUNT_LOW:   return DITHER_COUNT - 1;
    case DITHER_RAMP_DOWN:
    case DITHER_RAMP_UP:     return 2 * DITHER_RAMP - 1;
    default:                 return 0;
  }
}

// Dither step request on AA or BA in this cycle
static void dither_request(bt_loops_t *l, int on_beta, int step, int ramp) {
  if (on_beta) {
    l->beta_step = step;
    l->beta_ramp = ramp;
  } else {
    l->alpha_step = step;
    l->alpha_ramp = ramp;
  }
}

// Step request of the dither in this cycle, then its state at the edge. The
// eight-state build dithers AA and BA in turn: the second half of ramp up
// moves the other accumulator up, which the next round counts and decides on.
// The turn returns to AA with the phase whenever the dither stops, so every
// run starts on AA.
static void dither_edge(dm_bt_t *m, const bt_vec_t *late, int dithering) {
  bt_loops_t *l = &m->loop;
  int phase = l->dither_phase;
  int last = l->dither_timer == dither_last(phase);
  int wide = m->states == 8;
  int round = l->dither_beta;

  if (dithering) {
    if (phase == DITHER_FIRST) dither_request(l, round, 1, 1);
    if (phase == DITHER_RAMP_UP)
      dither_request(l, wide && l->dither_timer >= DITHER_RAMP ? !round : round, 1, 1);
    if (phase == DITHER_RAMP_DOWN) dither_request(l, round, -1, 1);
    if (phase == DITHER_COUNT_LOW && last)
      dither_request(l, round,
                     l->count_high < l->count_low ? 1 : (l->count_low < l->count_high ? -1 : 0), 0);
  }

  if (!m->rst_n) {
    l->count_high = l->count_low = 0;
  } else if (dithering) {
    if (phase == DITHER_SETTLE_HIGH) l->count_high = 0;
    else if (phase == DITHER_COUNT_HIGH) l->count_high += l->dither_pop;
    if (phase == DITHER_SETTLE_LOW) l->count_low = 0;
    else if (phase == DITHER_COUNT_LOW) l->count_low += l->dither_pop;
  }

  int pop = 0;
  if (m->rst_n && late && late->mlse)
    for (int p = 0; p < DITHER_POSITIONS; p++) pop += late->rel[p] == 0;
  l->dither_pop = pop;

  if (!m->rst_n || !dithering) {
    l->dither_phase = DITHER_IDLE;
    l->dither_timer = 0;
    l->dither_beta = 0;
  } else if (last) {
    if (wide && phase == DITHER_RAMP_UP) l->dither_beta = !round;
    static const int next[] = {DITHER_FIRST, DITHER_SETTLE_HIGH, DITHER_COUNT_HIGH, DITHER_RAMP_DOWN,
                               DITHER_SETTLE_LOW, DITHER_COUNT_LOW, DITHER_RAMP_UP,
                               DITHER_SETTLE_HIGH};
    l->dither_phase = next[phase];
    l->dither_timer = 0;
  } else {
    l->dither_timer++;
  }
}

static void adapt_edge(dm_bt_t *m, const bt_vec_t *late, int scale, int alpha, int beta) {
  bt_loops_t *l = &m->loop;
  const bt_loop_regs_t *r = &l->seen;
  int running = m->owner_eff == 1 && l->allow && !BT_FIELD(r->adapt_ctrl, BT_ADAPT_FREEZE) &&
                m->rst_n;
  int quiet = m->cycle - l->last_reload >= ADAPT_HOLD;
  int mu = BT_FIELD(l->adapt_ctrl_prev, BT_ADAPT_MU);
  int mu_target = BT_FIELD(r->adapt_ctrl, BT_ADAPT_MU_TARGET);
  int commit_log2 = BT_FIELD(r->adapt_ctrl, BT_ADAPT_COMMIT_LOG2);
  if (mu_target > 8) mu_target = 8;

  // acquisition gear, each shift taken off its step down to 0. The tap step
  // takes MU and GEAR_MU of the cycle before, with the gear of this cycle.
  if (l->gear_count) {
    int gear_mu = BT_FIELD(l->adapt_ctrl_prev, BT_ADAPT_GEAR_MU);
    int gear_target = BT_FIELD(r->adapt_ctrl, BT_ADAPT_GEAR_TARGET);
    mu = mu > gear_mu ? mu - gear_mu : 0;
    mu_target = mu_target > gear_target ? mu_target - gear_target : 0;
  }
  l->adapt_ctrl_prev = r->adapt_ctrl;
  if (commit_log2 < 6) commit_log2 = 6;

  adapt_capture(m, m->cycle - 5);

  // write sequence, from the accumulators as they are in this cycle
  int step = l->commit_count & ((1 << commit_log2) - 1);
  if (l->sequence && (!running || l->reload)) l->sequence = 0;
  if (!l->sequence && step == 0 && running && quiet) l->sequence = 1;
  if (l->sequence && !l->external) {
    if (step < DM_BT_TAPS) {
      bt_shadow_write(m, step, dm_bt_adapt_coef(l->acc[step]));
    } else if (step == DM_BT_CURSOR_INDEX) {
      bt_shadow_write(m, DM_BT_CURSOR_INDEX, l->cursor);
    } else if (step == DM_BT_CURSOR_INDEX + 1) {
      m->req[DM_BT_SRC_ADAPT] = 1;
      m->last_commit_req = m->cycle;
    }
  }
  if (step >= DM_BT_CURSOR_INDEX + 1) l->sequence = 0;

  // AA step decided in the last cycle. Tap C + 1 is pulled with a full step
  // by the main tap times the AA step, which keeps the FFE output on the
  // moved target while the other taps catch up.
  int target_move = 1 << (8 - mu_target);
  int move = l->alpha_ramp ? 256 : target_move;
  int alpha_moves = m->rst_n && l->mlse_mode && l->mlse_mode_prev;
  int32_t next_alpha = l->alpha_acc;
  int tie = 0;
  if (alpha_moves && l->alpha_step > 0) {
    next_alpha = (int32_t)clamp64(l->alpha_acc + move, 0, (1 << 16) - 1);
    tie = next_alpha - l->alpha_acc == move;
  } else if (alpha_moves && l->alpha_step < 0) {
    next_alpha = (int32_t)clamp64(l->alpha_acc - move, 0, (1 << 16) - 1);
    tie = l->alpha_acc - next_alpha == move ? -1 : 0;
  }
  int64_t pending = tie ? (int64_t)tie * (l->acc[l->cursor] >> 16) * move : 0;

  // BA step decided in the last cycle, which pulls tap C + 2 in the same way
  int wide = m->states == 8;
  int beta_move = l->beta_ramp ? 256 : target_move;
  int32_t next_beta = l->beta_acc;
  int tie2 = 0;
  if (alpha_moves && l->beta_step) {
    int64_t want = l->beta_acc + (int64_t)l->beta_step * beta_move;
    next_beta = (int32_t)clamp64(want, -(1 << 15), (1 << 15) - 1);
    tie2 = next_beta == want ? l->beta_step : 0;
  }
  int64_t pending2 = tie2 ? (int64_t)tie2 * (l->acc[l->cursor] >> 16) * beta_move : 0;

  // Taps C + 1 and C + 2 take the step and pull of the last cycle, one
  // saturation for both
  int tied = l->cursor + 1;
  int tied2 = wide ? l->cursor + 2 : DM_BT_TAPS;
  if (tied < DM_BT_TAPS && m->rst_n)
    l->acc[tied] = (int32_t)clamp64(l->acc[tied] + l->tied_pending, -(1 << 25), (1 << 25) - 1);
  if (tied2 < DM_BT_TAPS && m->rst_n)
    l->acc[tied2] = (int32_t)clamp64(l->acc[tied2] + l->tied2_pending, -(1 << 25), (1 << 25) - 1);

  // update from the late tap
  int update = running && late && quiet;
  int dither_mode = BT_FIELD(r->adapt_ctrl, BT_ADAPT_DITHER) && !l->gear_count;
  int dithering = running && l->mlse_mode && l->mlse_mode_prev &&
                  BT_FIELD(r->adapt_ctrl, BT_ADAPT_ALPHA_EN) && dither_mode;
  l->alpha_step = 0;
  l->alpha_ramp = 0;
  l->beta_step = 0;
  l->beta_ramp = 0;
  if (update) {
    int64_t v = m->cycle - DM_BT_AT_LATE_TAP;
    int p = l->position_of[v & LOOP_MASK];
    const uint8_t *sym = late->sym;
    int a = sym[p], a_prev = sym[p - 1];
    int target = wide ? dm_bt_adapt_target_beta(scale, alpha, beta, a, a_prev, sym[p - 2])
                      : dm_bt_adapt_target(scale, alpha, a, a_prev);
    int s = sign_of(late->y[p] - target);
    const int8_t *w = l->window[v & LOOP_MASK];
    for (int k = 0; k < DM_BT_TAPS; k++)
      if (k != l->cursor && k != l->cursor - 1 && k != tied && k != tied2)
        l->acc[k] = dm_bt_adapt_step(l->acc[k], s, w[k], mu);
    if (tied < DM_BT_TAPS) pending -= (int64_t)s * w[tied] * ((int64_t)1 << (16 - mu));
    if (tied2 < DM_BT_TAPS) pending2 -= (int64_t)s * w[tied2] * ((int64_t)1 << (16 - mu));
    int level = 256 * level_of(a) + alpha * level_of(a_prev);
    if (wide) level += beta * level_of(sym[p - 2]);
    l->scale_acc = (int32_t)clamp64(l->scale_acc + s * sign_of(level) * target_move, 0, (1 << 17) - 1);

    // alpha from the error signs at p - 1 and p, which are uncorrelated on
    // the right target, and beta from those at p - 2 and p
    if (l->mlse_mode && l->mlse_mode_prev && BT_FIELD(r->adapt_ctrl, BT_ADAPT_ALPHA_EN) &&
        p >= (wide ? 3 : 2) && late->mlse && !dither_mode) {
      int target_prev = wide ? dm_bt_adapt_target_beta(scale, alpha, beta, a_prev, sym[p - 2],
                                                       sym[p - 3])
                             : dm_bt_adapt_target(scale, alpha, a_prev, sym[p - 2]);
      l->alpha_step = -s * sign_of(late->y[p - 1] - target_prev);
      if (wide && p >= 4) {
        int target_before = dm_bt_adapt_target_beta(scale, alpha, beta, sym[p - 2], sym[p - 3],
                                                    sym[p - 4]);
        l->beta_step = -s * sign_of(late->y[p - 2] - target_before);
      }
    }
    if (l->updates != 0xFFFFFFFFu) l->updates++;
  }
  l->tied_pending = m->rst_n ? pending : 0;
  l->tied2_pending = m->rst_n ? pending2 : 0;
  dither_edge(m, late, dithering);

  // target accumulators
  if (!m->rst_n || (l->state == DM_STATE_WAIT_SIGNAL && l->first))
    l->scale_acc = 256 * BT_FIELD(r->adapt_init, BT_INIT_SCALE);
  if (!m->rst_n || !l->mlse_mode) l->alpha_acc = 0;
  else if (!l->mlse_mode_prev) l->alpha_acc = 256 * BT_FIELD(r->adapt_init, BT_INIT_ALPHA);
  else l->alpha_acc = next_alpha;
  if (!m->rst_n || !l->mlse_mode) l->beta_acc = 0;
  else if (!l->mlse_mode_prev) l->beta_acc = 256 * bt_sext(r->adapt_init >> BT_BETA_LSB, 8);
  else l->beta_acc = next_beta;

  // reload from the active set as it stands in this cycle
  if (l->reload) {
    for (int k = 0; k < DM_BT_TAPS; k++) l->acc[k] = 65536 * m->active.coef[k];
    l->cursor = m->active.cursor;
  }

  if (!m->rst_n) {
    l->commit_count = 0;
    l->sequence = 0;
    l->updates = 0;
    l->position = m->first_position;
    memset(l->window, 0, sizeof(l->window));
  } else {
    l->commit_count = (l->commit_count + 1) & 0xFFFF;
  }
}

// -----------------------------------------------------------------------------
// Scale tracker, edge ending the current cycle
// -----------------------------------------------------------------------------
// TA moves toward half the mean |y| of positions 0 to 31 of the early tap,
// which is L for equally likely PAM4 symbols. The sum of a valid vector is
// registered and taken at the next edge.
static void track_edge(dm_bt_t *m, const bt_vec_t *early, int tracking) {
  bt_loops_t *l = &m->loop;
  int32_t next = l->track_acc;
  if (tracking && l->track_valid) {
    int error = l->track_sum - 64 * (l->track_acc >> 8);
    next = (int32_t)clamp64(l->track_acc + dm_bt_round_shift(error, 5), 0, (1 << 17) - 1);
  }
  if (!m->rst_n || (l->state == DM_STATE_WAIT_SIGNAL && l->first))
    next = 256 * BT_FIELD(l->seen.adapt_init, BT_INIT_SCALE);
  l->track_acc = next;

  l->track_valid = m->rst_n && early;
  l->track_sum = 0;
  if (early)
    for (int p = 0; p < 32; p++) l->track_sum += abs(early->y[p]);
}

// -----------------------------------------------------------------------------
// Link sequencer, edge ending the current cycle
// -----------------------------------------------------------------------------
static int at_least_one(int count) { return count ? count : 1; }

static int rank_count(const bt_loop_regs_t *r) {
  int count = BT_FIELD(r->seq_rank, BT_RANK_COUNT);
  return count < 1 ? 1 : (count > PRESETS ? PRESETS : count);
}

static int rank_log2(const bt_loop_regs_t *r) {
  int log2 = BT_FIELD(r->seq_rank, BT_RANK_LOG2);
  return log2 < RANK_LOG2_MIN ? RANK_LOG2_MIN : (log2 > RANK_LOG2_MAX ? RANK_LOG2_MAX : log2);
}

// Ascending score over the ranked presets, ties to the lower index, with the
// presets left out of the ranking behind them in index order. The preset that
// last locked goes to the front.
static void seq_order(bt_loops_t *l, int count) {
  int order[PRESETS];
  for (int i = 0; i < PRESETS; i++) order[i] = i;
  for (int i = 1; i < count; i++) {
    int j = i;
    while (j > 0 && l->score[order[j - 1]] > l->score[i]) {
      order[j] = order[j - 1];
      j--;
    }
    order[j] = i;
  }

  if (l->last_valid) {
    int j = 0;
    while (order[j] != l->last) j++;
    for (; j > 0; j--) order[j] = order[j - 1];
    order[0] = l->last;
  }
  memcpy(l->order, order, sizeof(order));
}

static void seq_enter(bt_loops_t *l, int state) {
  l->state = state;
  l->first = 1;
  l->timer = 0;
  l->window_sum = 0;
  l->drift_sum = 0;
  l->windows = 0;
  l->good_run = 0;
  l->bad_run = 0;
  l->moved = 0;
}

static void seq_relock(bt_loops_t *l, int cause) {
  seq_enter(l, DM_STATE_WAIT_SIGNAL);
  l->cause = cause;
  if (l->relocks != 0xFFFFFFFFu) l->relocks++;
  l->relock_irq = 1;
}

static void seq_edge(dm_bt_t *m, int los, int prbs_lock, int acquire) {
  bt_loops_t *l = &m->loop;
  const bt_loop_regs_t *r = &l->seen;
  int state = l->state;
  int run = BT_FIELD(r->seq_ctrl, BT_SEQ_AUTO) && (m->ctrl_seen & DM_CTRL_LANE_EN) && m->rst_n;
  int win_log2 = BT_FIELD(r->seq_lock, BT_SEQ_WIN_LOG2);
  if (win_log2 < 4) win_log2 = 4;
  int win_mask = (1 << win_log2) - 1;
  int64_t total = l->window_sum + l->count;
  int64_t drift = l->drift_sum + l->step_p;
  int64_t drift_limit = 4096 * (int64_t)l->lock_drift;
  int window_end = (l->timer & win_mask) == win_mask;
  int good = total <= BT_FIELD(r->seq_lock, BT_SEQ_THRESH) && drift <= drift_limit &&
             drift >= -drift_limit;
  int bins = at_least_one(BT_FIELD(r->seq_freq, BT_SEQ_BINS));
  int dwell = at_least_one(BT_FIELD(r->seq_time, BT_SEQ_DWELL));
  int lock_good = at_least_one(BT_FIELD(r->seq_time, BT_SEQ_LOCK_GOOD));
  int train = at_least_one(BT_FIELD(r->seq_time, BT_SEQ_TRAIN));
  int mlse_windows = at_least_one(BT_FIELD(r->seq_time, BT_SEQ_MLSE_WINDOWS));
  int timeout = at_least_one(BT_FIELD(r->seq_limit, BT_SEQ_PHASE_TIMEOUT));
  int lol_count = at_least_one(BT_FIELD(r->seq_limit, BT_SEQ_LOL_COUNT));
  int presets = rank_count(r);
  int slot_log2 = rank_log2(r) + 1;
  int early_thresh = BT_FIELD(r->seq_early, BT_EARLY_THRESH);
  int early_start = BT_FIELD(r->seq_early, BT_EARLY_START);

  if (l->acq_cycles != 0xFFFFFFFFu) l->acq_cycles++;

  // DRIFT is registered in the lock test
  l->lock_drift = m->rst_n ? BT_FIELD(r->seq_lock, BT_SEQ_DRIFT) : 0;

  l->first = 0;
  l->bin_first = 0;
  if (!m->rst_n) {
    seq_enter(l, DM_STATE_DISABLED);
    l->first = 0;
    l->cause = DM_CAUSE_NONE;
    l->relocks = 0;
    l->lock_time = 0;
    l->acq_cycles = 0;
    l->bin = 0;
    l->via_mlse = 0;
    l->relock_cmd = 0;
    l->preset_used = 0;
    l->last = 0;
    l->last_valid = 0;
    l->order_pos = 0;
    memset(l->order, 0, sizeof(l->order));
    memset(l->score, 0, sizeof(l->score));
    return;
  }

  // scores, in every cycle of the second half of a ranking slot
  if (state == DM_STATE_RANK && (l->timer >> (slot_log2 - 1) & 1)) {
    int *score = &l->score[(l->timer >> slot_log2) & (PRESETS - 1)];
    *score = *score + l->count > SCORE_MAX ? SCORE_MAX : *score + l->count;
  }

  if (!run) {
    if (state != DM_STATE_DISABLED) seq_enter(l, DM_STATE_DISABLED);
    l->relock_cmd = 0;
    return;
  }

  int restart = 0;
  if (state == DM_STATE_DISABLED) {
    seq_enter(l, DM_STATE_WAIT_SIGNAL);
  } else if (los && state >= (int)DM_STATE_FREQ_SEARCH) {
    seq_relock(l, DM_CAUSE_LOS);
  } else if (l->relock_cmd) {
    seq_relock(l, DM_CAUSE_HOST);
  } else {
    switch (state) {
      case DM_STATE_WAIT_SIGNAL:
        if (los) break;
        if (presets >= 2) {
          seq_enter(l, DM_STATE_RANK);
          memset(l->score, 0, sizeof(l->score));
        } else {
          seq_enter(l, DM_STATE_FREQ_SEARCH);
          memset(l->order, 0, sizeof(l->order));
          l->order_pos = 0;
          l->bin = 0;
          l->bin_first = 1;
        }
        break;
      case DM_STATE_RANK:
        if (l->timer < (presets << slot_log2) - 1) break;
        seq_order(l, presets);
        seq_enter(l, DM_STATE_FREQ_SEARCH);
        l->order_pos = 0;
        l->bin = 0;
        l->bin_first = 1;
        break;
      case DM_STATE_FREQ_SEARCH: {
        // An early fail ends the bin like a bad last window
        int early = early_thresh && l->windows >= early_start && total > early_thresh;
        if (!early) {
          if (!window_end || ++l->windows < dwell) break;
          if (good) {
            seq_enter(l, DM_STATE_PHASE_LOCK);
            break;
          }
        }
        if (l->bin + 1 < bins) {
          l->bin++;
        } else if (l->order_pos + 1 < presets) {
          l->order_pos++;
          l->bin = 0;
        } else {
          seq_relock(l, DM_CAUSE_SEARCH);
          break;
        }
        l->bin_first = 1;
        l->windows = 0;
        restart = 1;
        break;
      }
      case DM_STATE_PHASE_LOCK:
        if (!window_end) break;
        l->windows++;
        l->good_run = good ? l->good_run + 1 : 0;
        if (l->good_run >= lock_good) seq_enter(l, DM_STATE_TRAIN);
        else if (l->windows >= timeout) seq_relock(l, DM_CAUSE_TIMEOUT);
        break;
      case DM_STATE_TRAIN:
        if (!window_end || ++l->windows < train) break;
        if (!good) {
          seq_relock(l, DM_CAUSE_TIMEOUT);
        } else if (BT_FIELD(r->seq_ctrl, BT_SEQ_MLSE)) {
          seq_enter(l, DM_STATE_MLSE_ENABLE);
        } else {
          seq_enter(l, DM_STATE_LOCKED);
          l->via_mlse = 0;
        }
        break;
      case DM_STATE_MLSE_ENABLE:
        if (!l->moved) {
          if (l->timer == MLSE_FILL - 1) {
            l->moved = 1;
            l->windows = 0;
            restart = 1;
          }
          break;
        }
        if (!window_end || ++l->windows < mlse_windows || acquire) break;
        if (good) {
          seq_enter(l, DM_STATE_LOCKED);
          l->via_mlse = 1;
        } else {
          seq_relock(l, DM_CAUSE_TIMEOUT);
        }
        break;
      case DM_STATE_LOCKED:
        if (!window_end) break;
        l->bad_run = !good || (BT_FIELD(r->seq_ctrl, BT_SEQ_PRBS_LOL) && !prbs_lock)
                         ? l->bad_run + 1 : 0;
        if (l->bad_run >= lol_count) seq_relock(l, DM_CAUSE_LOL);
        break;
      default:
        break;
    }
  }
  l->relock_cmd = 0;

  // lock time and last preset, loaded as locked is entered so they read with SEQ_STATUS
  if (l->first && l->state == DM_STATE_LOCKED) {
    l->lock_time = l->acq_cycles;
    l->last = l->preset_used;
    l->last_valid = 1;
  }

  if (l->first || restart) {
    l->timer = 0;
    l->window_sum = 0;
    l->drift_sum = 0;
  } else {
    l->timer = (l->timer + 1) & 0xFFFF;
    l->window_sum = window_end ? 0 : total;
    l->drift_sum = window_end ? 0 : drift;
  }
  if (window_end) {
    l->last_count = total;
    l->last_drift = drift;
  }
  if (l->first && l->state == DM_STATE_WAIT_SIGNAL) l->acq_cycles = 0;
}

// -----------------------------------------------------------------------------
// Clock recovery, edge ending the current cycle
// -----------------------------------------------------------------------------
static void cdr_edge(dm_bt_t *m, int64_t det) {
  bt_loops_t *l = &m->loop;
  const bt_loop_regs_t *r = &l->seen;
  int state = l->state;

  // N and MAX_STEP are taken one cycle ahead of the edge, like the gains
  int period = 1 << l->log2_next;
  int max_step = l->max_step_next;
  int log2 = BT_FIELD(r->cdr_ctrl, BT_CDR_UPDATE_LOG2);
  l->log2_next = log2 > 4 ? 4 : log2;
  l->max_step_next = BT_FIELD(r->cdr_ctrl, BT_CDR_MAX_STEP);

  l->det[m->cycle & DET_MASK] = det;
  l->step_p = 0;

  // Gains are picked one cycle ahead of the update edge that uses them
  int kp = l->kp_next, ki = l->ki_next;
  int track = state == DM_STATE_TRAIN || state == DM_STATE_MLSE_ENABLE || state == DM_STATE_LOCKED;
  l->kp_next = track ? BT_FIELD(r->cdr_gain, BT_CDR_KP_TRK) : BT_FIELD(r->cdr_gain, BT_CDR_KP_ACQ);
  l->ki_next = track ? BT_FIELD(r->cdr_gain, BT_CDR_KI_TRK) : BT_FIELD(r->cdr_gain, BT_CDR_KI_ACQ);
  if (state == DM_STATE_DISABLED) {
    l->phase = (int32_t)(r->pi_manual & 0x7F) << 12;
    l->freq = 0;
  }
  if (!m->rst_n) {
    l->freq = 0;
    l->update_count = 0;
    l->det_sum = 0;
    l->pend_valid = 0;
    l->pend_rank = 0;
    memset(l->det, 0, sizeof(l->det));
    memset(&l->carry, 0, sizeof(l->carry));
    return;
  }

  // An update edge with the loop running and FREEZE at 0 takes S, the gains,
  // N and MAX_STEP, and the edge ending the next cycle writes F and PH. A
  // clear or preset of F in that cycle wins over its write, and PH still takes
  // the step formed from F before it. The sum restarts at every update edge.
  int update_edge = (l->update_count & (period - 1)) == period - 1;
  int64_t sum = l->det_sum + l->det[(m->cycle - CDR_DET_LATENCY) & DET_MASK];
  l->det_sum = update_edge ? 0 : sum;
  int acquiring = state == DM_STATE_FREQ_SEARCH || state == DM_STATE_PHASE_LOCK;
  int tracking = state == DM_STATE_TRAIN || state == DM_STATE_MLSE_ENABLE || state == DM_STATE_LOCKED;
  int preset = state == DM_STATE_FREQ_SEARCH && l->bin_first;
  int freq = l->freq;
  if (l->pend_valid) {
    l->step_p = clamp64(dm_bt_round_shift(l->pend_sum, l->pend_kp), -DRIFT_LIMIT, DRIFT_LIMIT - 1);
    if (state != DM_STATE_DISABLED)
      dm_bt_cdr_update(l->pend_sum, l->pend_kp, l->pend_ki, l->pend_period, l->pend_max_step,
                       &freq, &l->phase);
  } else if (l->pend_rank && state != DM_STATE_DISABLED) {
    l->phase = (int32_t)((l->phase + ((int32_t)l->pend_rank << 12)) & 0x7FFFF);
  }
  if (state == DM_STATE_WAIT_SIGNAL && l->first) {
    l->freq = 0;
  } else if (preset) {
    l->freq = dm_bt_freq_preset(l->bin, BT_FIELD(r->seq_freq, BT_SEQ_STEP));
  } else if (state != DM_STATE_DISABLED) {
    l->freq = freq;
  }
  l->pend_valid = update_edge && (acquiring || tracking) && !BT_FIELD(r->cdr_ctrl, BT_CDR_FREEZE) &&
                  !preset;
  l->pend_sum = sum;
  l->pend_kp = kp;
  l->pend_ki = ki;
  l->pend_period = period;
  l->pend_max_step = max_step;

  // In ranking an update edge makes no update, and the write edge after it
  // turns PH by whole codes so every preset sees the phases of the UI
  int rank_step = BT_FIELD(r->seq_rank, BT_RANK_STEP);
  l->pend_rank = update_edge && state == DM_STATE_RANK ? (rank_step < max_step ? rank_step : max_step) : 0;
  l->update_count = (l->update_count + 1) & 15;
}

// -----------------------------------------------------------------------------
// Edge ending the current cycle
// -----------------------------------------------------------------------------
// Runs ahead of the bank arbitration and the level estimator, so the requests
// of this cycle meet the host's there. Every input is its value in this cycle.
void bt_loops_edge(dm_bt_t *m) {
  bt_loops_t *l = &m->loop;
  const bt_img_t *now = &m->img[m->cycle & IMG_MASK];
  const bt_vec_t *early = bt_point(m, DM_BT_AT_EARLY_TAP);
  const bt_vec_t *late = bt_point(m, DM_BT_AT_LATE_TAP);
  int scale = l->scale_acc >> 8;
  int alpha = l->alpha_acc >> 8;
  int beta = l->beta_acc >> 8;

  l->gear_now = l->gear_count != 0;
  if (l->relock_irq) {
    m->irq_events |= DM_IRQ_RELOCK;
    l->relock_irq = 0;
  }

  int64_t det = detector(m, early, late, scale);
  l->count = l->count_next;
  l->count_next = m->rst_n ? l->count_flags : 0;
  l->count_flags = lock_count(m, early, late);

  // sequencer requests of this cycle
  int load = -1;
  int slot_mask = (2 << rank_log2(&l->seen)) - 1;
  if (m->rst_n && l->first && l->state == DM_STATE_WAIT_SIGNAL)
    load = l->last_valid ? l->last : 0;
  if (m->rst_n && l->state == DM_STATE_RANK && (l->timer & slot_mask) == 0)
    load = (l->timer >> rank_log2(&l->seen) >> 1) & (PRESETS - 1);
  if (m->rst_n && l->state == DM_STATE_FREQ_SEARCH && l->bin_first && l->bin == 0)
    load = l->order[l->order_pos];
  if (load >= 0) l->preset_used = load;
  if (!l->external) {
    m->adapt_enable = l->allow;
    if (load >= 0) {
      m->req[DM_BT_SRC_SEQ_PRESET] = 1;
      m->seq_index = load;
      m->last_commit_req = m->cycle;
    }
    if (m->rst_n && l->first && l->state == DM_STATE_MLSE_ENABLE && m->owner_eff == 0) {
      m->req[DM_BT_SRC_SEQ_SHADOW] = 1;
      m->last_commit_req = m->cycle;
    }
  }

  // Under host ownership the table waits for the committed set at the FFE
  // output, cycle 11 of MLSE enable, and L takes the host's scale with the
  // commit
  int host_commit = m->rst_n && l->first && l->state == DM_STATE_MLSE_ENABLE && m->owner_eff == 0;
  if (m->rst_n && l->first && l->state == DM_STATE_MLSE_ENABLE) l->host_set = m->owner_eff == 0;
  int host_init = l->state == DM_STATE_MLSE_ENABLE && !l->moved && l->timer == SET_AT_FFE &&
                  l->host_set;
  if ((l->first && l->state == DM_STATE_MLSE_ENABLE && m->owner_eff != 0) || host_init)
    bt_level_init_from(m, scale, BT_FIELD(l->seen.adapt_init, BT_INIT_ALPHA),
                       bt_sext(l->seen.adapt_init >> BT_BETA_LSB, 8));
  if (!m->rst_n) l->host_set = 0;

  // L follows the scale tracker in ranking, frequency search and phase lock
  int tracking = m->rst_n && BT_FIELD(l->seen.seq_ctrl, BT_SEQ_TRACK) &&
                 (l->state == DM_STATE_RANK || l->state == DM_STATE_FREQ_SEARCH ||
                  l->state == DM_STATE_PHASE_LOCK);
  int track_scale = l->track_acc >> 8;
  track_edge(m, early, tracking);

  adapt_edge(m, late, scale, alpha, beta);
  if (tracking) l->scale_acc = 256 * track_scale;
  if (host_commit) l->scale_acc = 256 * BT_FIELD(l->seen.adapt_init, BT_INIT_SCALE);
  cdr_edge(m, det);
  seq_edge(m, (now->status & DM_STATUS_LOS) != 0, (now->status & DM_STATUS_PRBS_LOCK) != 0,
           l->gear_count != 0);

  // gear count, loaded in the first cycle of MLSE mode under adaptation ownership
  if (!m->rst_n || !l->mlse_mode)
    l->gear_count = 0;
  else if (!l->mlse_mode_prev && m->owner_eff == 1)
    l->gear_count = 256 * BT_FIELD(l->seen.adapt_ctrl, BT_ADAPT_GEAR_TIME);
  else if (l->gear_count)
    l->gear_count--;

  // a cycle with rst_n low counts as slicer mode, so AA reloads after it
  l->rst_prev = m->rst_n;
  l->owner_prev = m->owner_eff;
  l->mlse_mode_prev = m->rst_n && l->mlse_mode;
}

// After the register file edge: presetn, the seen copies and pi_code of cycle
// t + 2, which shows PH whenever SEQ_CTRL.AUTO is 1 in cycle t + 1
void bt_loops_after(dm_bt_t *m) {
  bt_loops_t *l = &m->loop;
  if (!m->presetn) l->phase = 0;
  l->reg.pi_manual = m->pi_manual;
  l->seen = l->reg;
  int code = BT_FIELD(l->reg.seq_ctrl, BT_SEQ_AUTO) ? l->phase >> 12 : (int)(m->pi_manual & 0x7F);
  m->pi_hist[(m->cycle + 2) & CYC_MASK] = (uint8_t)code;
}

// -----------------------------------------------------------------------------
// Queries
// -----------------------------------------------------------------------------
int dm_bt_seq_state(const dm_bt_t *m) { return m->loop.state; }

int dm_bt_seq_cause(const dm_bt_t *m) { return m->loop.cause; }

int dm_bt_seq_bin(const dm_bt_t *m) { return m->loop.bin; }

uint32_t dm_bt_seq_relocks(const dm_bt_t *m) { return m->loop.relocks; }

uint32_t dm_bt_seq_lock_time(const dm_bt_t *m) { return m->loop.lock_time; }

int dm_bt_seq_hold(const dm_bt_t *m) { return m->loop.hold; }

int dm_bt_seq_preset(const dm_bt_t *m) { return m->loop.preset_used; }

int dm_bt_seq_last(const dm_bt_t *m) { return m->loop.last_valid ? m->loop.last : -1; }

int dm_bt_seq_order(const dm_bt_t *m, int position) { return m->loop.order[position & (PRESETS - 1)]; }

int dm_bt_seq_score(const dm_bt_t *m, int preset) { return m->loop.score[preset & (PRESETS - 1)]; }

int dm_bt_seq_lock_count(const dm_bt_t *m) { return m->loop.count; }

int64_t dm_bt_seq_window_count(const dm_bt_t *m) { return m->loop.last_count; }

int64_t dm_bt_seq_window_drift(const dm_bt_t *m) { return m->loop.last_drift; }

int dm_bt_cdr_phase(const dm_bt_t *m) { return m->loop.phase; }

int dm_bt_cdr_freq(const dm_bt_t *m) { return m->loop.freq; }

int dm_bt_target_scale(const dm_bt_t *m) { return m->loop.scale_acc >> 8; }

int dm_bt_target_alpha(const dm_bt_t *m) { return m->loop.alpha_acc >> 8; }

int dm_bt_target_beta(const dm_bt_t *m) { return m->loop.beta_acc >> 8; }

uint32_t dm_bt_adapt_updates(const dm_bt_t *m) { return m->loop.updates; }

int dm_bt_adapt_acquire(const dm_bt_t *m) { return m->loop.gear_count != 0; }

int32_t dm_bt_adapt_acc(const dm_bt_t *m, int tap) { return m->loop.acc[tap & (DM_BT_TAPS - 1)]; }

int dm_bt_adapt_cursor(const dm_bt_t *m) { return m->loop.cursor; }
