// =============================================================================
// tical_model.c : cycle model of the TI-ADC calibration unit
// =============================================================================
#include "tical_model.h"

#include <string.h>

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
static int clamp(int64_t value, int low, int high) {
  return value < low ? low : value > high ? high : (int)value;
}

// Clamp that also counts the limit it took
static int clamp_counted(int64_t value, int low, int high, long counts[2]) {
  if (value < low) counts[0]++;
  if (value > high) counts[1]++;
  return clamp(value, low, high);
}

static int sign64(int64_t value) { return value > 0 ? 1 : value < 0 ? -1 : 0; }

static int window_length(int win_log2) {
  int k = win_log2 < TM_WIN_MIN ? TM_WIN_MIN : win_log2 > TM_WIN_MAX ? TM_WIN_MAX : win_log2;
  return 1 << k;
}

// round(4096 / n), 0 for n = 0
int tm_recip(int n) { return n ? ((2 << TM_RECIP_SHIFT) / n + 1) / 2 : 0; }

// round(z * R[n] / 4096), ties toward plus infinity
static int64_t mean_of(int64_t sum, int n) {
  int64_t z = sum * tm_recip(n);
  return (z + (1 << (TM_RECIP_SHIFT - 1))) >> TM_RECIP_SHIFT;
}

void tm_init(tm_t *m, int lanes) {
  memset(m, 0, sizeof(*m));
  m->lanes  = lanes;
  m->length = window_length(TM_WIN_MIN);
}

// -----------------------------------------------------------------------------
// Commit of one period
// -----------------------------------------------------------------------------
static void commit(tm_t *m) {
  uint32_t sat   = m->snap_saturated;
  uint32_t own   = sat | m->snap_manual;
  uint32_t near  = sat | (sat << 1 | sat >> 31) | (sat >> 1 | sat << 31);
  uint32_t omask = m->snap.offset_en ? ~own : 0;
  uint32_t gmask = m->snap.gain_en ? ~own : 0;
  uint32_t tmask = m->snap.skew_en ? ~(own | near) : 0;
  int      ng    = 0;
  int      nt    = 0;
  int64_t  msum  = 0;
  int64_t  dsum  = 0;

  int64_t all = 0;
  for (int s = 0; s < TM_SLICES; s++) all += m->sum_magnitude[s];
  all >>= 6 + __builtin_ctz((unsigned)m->length);
  m->level = all > TM_LEVEL_MAX ? TM_LEVEL_MAX : (int)all;

  m->committed      = 1;
  m->commit_update  = m->snap_update;
  m->saturated      = sat;
  m->gain_mask      = m->snap_update ? gmask : 0;
  m->skew_mask      = m->snap_update ? tmask : 0;
  if (!m->snap_update) return;
  if (m->updates != TM_COUNT_MAX) m->updates++;

  for (int s = 0; s < TM_SLICES; s++) {
    if (gmask >> s & 1) {
      ng++;
      msum += m->sum_magnitude[s];
    }
    if (tmask >> s & 1) {
      nt++;
      dsum += m->sum_skew[s];
    }
  }

  // Steps
  int     gain_next[TM_SLICES];
  int     trim_next[TM_SLICES];
  int64_t gain_total = 0;
  int64_t trim_total = 0;

  for (int s = 0; s < TM_SLICES; s++) {
    gain_next[s] = m->gain_state[s];
    trim_next[s] = m->trim_state[s];
    if (omask >> s & 1) {
      int step           = -sign64(m->sum_offset[s]) * (1 << m->snap.offset_step);
      m->offset_state[s] = clamp_counted((int64_t)m->offset_state[s] + step, TM_OFFSET_MIN * (1 << TM_FRAC),
                                         TM_OFFSET_MAX << TM_FRAC, m->offset_clamps);
    }
    if (gmask >> s & 1) {
      int step     = -sign64((int64_t)ng * m->sum_magnitude[s] - msum) * (1 << m->snap.gain_step);
      gain_next[s] = m->gain_state[s] + step;
      gain_total += gain_next[s] - (TM_GAIN_UNITY << TM_FRAC);
    }
    if (tmask >> s & 1) {
      int step     = -sign64((int64_t)nt * m->sum_skew[s] - dsum) * (1 << m->snap.trim_step);
      trim_next[s] = m->trim_state[s] + step;
      trim_total += trim_next[s];
    }
  }

  // Common mode over the updating slices
  int64_t gain_mean = mean_of(gain_total, ng);
  int64_t trim_mean = mean_of(trim_total, nt);

  for (int s = 0; s < TM_SLICES; s++) {
    if (gmask >> s & 1)
      m->gain_state[s] = clamp_counted(gain_next[s] - gain_mean, 0, TM_GAIN_MAX << TM_FRAC, m->gain_clamps);
    if (tmask >> s & 1)
      m->trim_state[s] = clamp_counted(trim_next[s] - trim_mean, TM_TRIM_MIN * (1 << TM_FRAC),
                                       TM_TRIM_MAX << TM_FRAC, m->trim_clamps);
  }
}

// -----------------------------------------------------------------------------
// One cycle
// -----------------------------------------------------------------------------
void tm_cycle(tm_t *m, const tm_in_t *in) {
  const tm_cfg_t *cfg = &in->cfg;

  if (m->t == 0) m->length = window_length(cfg->win_log2);

  int processing = m->t >= m->length;
  int last       = m->t == m->length + TM_PROCESS - 1;

  m->committed = 0;

  // Terms of the vector before this one, its neighbours on either side
  int term_valid = in->rst_n && m->window_valid && in->valid;
  int next_first = m->lanes > TM_SLICES ? m->window[TM_SLICES + 1] : in->sample[0];

  if (in->rst_n && !processing) {
    if (m->t == 0) {
      m->los_seen = 0;
      for (int s = 0; s < TM_SLICES; s++) {
        m->sum_offset[s]    = 0;
        m->sum_magnitude[s] = 0;
        m->sum_skew[s]      = 0;
        m->sat_hits[s]      = 0;
      }
    }
    m->los_seen |= in->los;
    if (term_valid) {
      for (int s = 0; s < TM_SLICES; s++) {
        int x         = m->window[s + 1];
        int before    = m->window[s];
        int after     = s == TM_SLICES - 1 ? next_first : m->window[s + 2];
        int level     = cfg->decided ? m->level : 0;
        int threshold = 2 * level;
        int decided   = x >= threshold ? 3 : x >= 0 ? 1 : x >= -threshold ? -1 : -3;
        int error     = x - decided * level;
        int skew      = (after >= 0) == (before >= 0) ? 0 : after >= 0 ? error : -error;
        int magnitude = x < 0 ? -x : x;
        m->sum_offset[s] += error;
        m->sum_magnitude[s] += magnitude;
        m->sum_skew[s] += skew;
        if (magnitude >= cfg->sat_level || (m->window_rail >> s & 1)) m->sat_hits[s]++;
      }
    }
  }

  // Snapshot at the first processing cycle
  if (in->rst_n && m->t == m->length) {
    m->snap           = *cfg;
    m->snap_manual  = 0;
    m->snap_saturated = 0;
    for (int s = 0; s < TM_SLICES; s++) {
      if (in->host.manual[s]) m->snap_manual |= 1u << s;
      if (m->sat_hits[s] > cfg->sat_count) m->snap_saturated |= 1u << s;
    }
    m->snap_update = cfg->enable && !cfg->freeze && !m->los_seen;
  }

  // Commit, then loads, which win
  if (in->rst_n && last) commit(m);

  if (!in->rst_n) {
    for (int s = 0; s < TM_SLICES; s++) {
      m->offset_state[s] = 0;
      m->gain_state[s]   = TM_GAIN_UNITY << TM_FRAC;
      m->trim_state[s]   = 0;
    }
  } else if (!processing || last) {
    for (int s = 0; s < TM_SLICES; s++) {
      if (!cfg->enable || in->host.manual[s]) {
        m->offset_state[s] = in->host.offset[s] * (1 << TM_FRAC);
        m->gain_state[s]   = in->host.gain[s] << TM_FRAC;
        m->trim_state[s]   = in->host.trim[s] * (1 << TM_FRAC);
      }
    }
  }

  // Rounded outputs
  for (int s = 0; s < TM_SLICES; s++) {
    int half     = 1 << (TM_FRAC - 1);
    m->offset[s] = (m->offset_state[s] + half) >> TM_FRAC;
    m->gain[s]   = (m->gain_state[s] + half) >> TM_FRAC;
    m->trim[s]   = (m->trim_state[s] + half) >> TM_FRAC;
  }

  // Period counter
  if (!in->rst_n) {
    m->t = 0;
  } else if (last) {
    m->t = 0;
  } else {
    m->t++;
  }

  // Input history
  if (!in->rst_n) {
    m->last_valid   = 0;
    m->window_valid = 0;
    m->saturated    = 0;
    m->updates      = 0;
    m->level        = 0;
  } else {
    m->window_valid = in->valid && m->last_valid;
    m->window[0]    = m->last_sample;
    for (int j = 0; j <= TM_SLICES && j < m->lanes; j++) m->window[j + 1] = in->sample[j];
    m->window_rail  = in->rail;
    m->last_valid  = in->valid;
    m->last_sample = in->sample[m->lanes - 1];
  }
}
