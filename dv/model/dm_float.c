// =============================================================================
// dm_float.c : double-precision receiver model
// =============================================================================
#include "dm_float.h"

#include <float.h>
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "dm_chan.h"

// -----------------------------------------------------------------------------
// Receiver state
// -----------------------------------------------------------------------------
#define STATES 4
#define STATES8 8

struct dm_float {
  int      lanes;
  int      cursor;
  double   coef[DM_CHAN_TAPS];
  double   level_scale;
  int      precoder;
  int      previous_level;
  int64_t  vectors;
  double  *window;
  double  *equalized;

  // Level table and its training sums
  double   levels[DM_FLOAT_LEVELS];
  double   train_sum[DM_FLOAT_LEVELS];
  int64_t  train_count[DM_FLOAT_LEVELS];

  // Viterbi survivors, one decision per state and symbol in a ring
  int      delay;
  int64_t  ring_symbols;
  uint8_t *survivor;
  float   *gap;
  double   metric[STATES];
  int      previous_detected;
  int     *detected;
  double  *margin;

  // Eight-state trellis on 1 + alpha D + beta D^2, per-survivor a[n-2]
  double   levels64[DM_FLOAT_LEVELS64];
  int      metric_form;
  uint8_t *survivor8;
  double   metric8[STATES8];
  uint8_t  member8[STATES8];
};

static void nominal_levels(dm_float_t *f) {
  for (int i = 0; i < DM_FLOAT_LEVELS; i++) f->levels[i] = f->level_scale * (2 * (i >> 2) - 3);
}

dm_float_t *dm_float_create(int lanes) {
  if (lanes < DM_CHAN_TAPS || lanes % DM_CHAN_SLICES) return NULL;
  dm_float_t *f = (dm_float_t *)calloc(1, sizeof(*f));
  if (!f) return NULL;
  f->lanes        = lanes;
  f->delay        = (DM_FLOAT_TRACEBACK + lanes - 1) / lanes;
  f->ring_symbols = (int64_t)(f->delay + 2) * lanes;
  f->window       = (double *)calloc(3 * (size_t)lanes, sizeof(double));
  f->equalized    = (double *)calloc((size_t)lanes, sizeof(double));
  f->survivor     = (uint8_t *)calloc((size_t)f->ring_symbols * STATES, 1);
  f->detected     = (int *)calloc((size_t)lanes, sizeof(int));
  f->gap          = (float *)calloc((size_t)f->ring_symbols * STATES, sizeof(float));
  f->margin       = (double *)calloc((size_t)lanes, sizeof(double));
  f->survivor8    = (uint8_t *)calloc((size_t)f->ring_symbols * STATES8, 1);
  if (!f->window || !f->equalized || !f->survivor || !f->detected || !f->gap || !f->margin ||
      !f->survivor8) {
    dm_float_free(f);
    return NULL;
  }
  f->coef[0]     = 1.0;
  f->level_scale = 1.0;
  nominal_levels(f);
  return f;
}

void dm_float_free(dm_float_t *f) {
  if (!f) return;
  free(f->window);
  free(f->equalized);
  free(f->survivor);
  free(f->detected);
  free(f->gap);
  free(f->margin);
  free(f->survivor8);
  free(f);
}

void dm_float_reset(dm_float_t *f) {
  memset(f->window, 0, 3 * (size_t)f->lanes * sizeof(double));
  memset(f->metric, 0, sizeof(f->metric));
  memset(f->metric8, 0, sizeof(f->metric8));
  memset(f->member8, 0, sizeof(f->member8));
  f->previous_level    = 0;
  f->previous_detected = 0;
  f->vectors           = 0;
}

void dm_float_set_ffe(dm_float_t *f, int cursor, const double *coef, double level_scale) {
  f->cursor = cursor;
  memcpy(f->coef, coef, sizeof(f->coef));
  f->level_scale = level_scale;
  nominal_levels(f);
}

void dm_float_set_precoder(dm_float_t *f, int on) { f->precoder = on != 0; }

int dm_float_design(dm_float_t *f, const dm_chan_t *c, int cursor, double alpha) {
  double coef[DM_CHAN_TAPS];
  double table[DM_FLOAT_LEVELS];
  double scale;
  if (dm_chan_design_target_real(c, cursor, alpha, coef, &scale)) return -1;
  if (dm_chan_design_levels(c, cursor, coef, table)) return -1;
  dm_float_set_ffe(f, cursor, coef, scale);
  dm_float_set_levels(f, table);
  return 0;
}

// -----------------------------------------------------------------------------
// Equalizer
// -----------------------------------------------------------------------------
// The window holds vectors v-2, v-1 and v, so every tap of an output in
// vector v-1 finds its sample for any cursor.
static int equalize(dm_float_t *f, const double *x) {
  int lanes = f->lanes;
  memmove(f->window, f->window + lanes, 2 * (size_t)lanes * sizeof(double));
  memcpy(f->window + 2 * lanes, x, (size_t)lanes * sizeof(double));
  f->vectors++;
  if (f->vectors < 2) return 0;

  for (int q = 0; q < lanes; q++) {
    const double *centre = f->window + lanes + q + f->cursor;
    double        sum    = 0.0;
    for (int k = 0; k < DM_CHAN_TAPS; k++) sum += f->coef[k] * centre[-k];
    f->equalized[q] = sum;
  }
  return 1;
}

static int decode(dm_float_t *f, int detected, int *previous) {
  int gray = detected;
  if (f->precoder) gray = (detected + *previous) & 3;
  *previous = detected;
  return dm_chan_gray_decode(gray);
}

// -----------------------------------------------------------------------------
// Slicer receiver
// -----------------------------------------------------------------------------
int dm_float_step(dm_float_t *f, const double *x, double *y, int *level, int *bits) {
  if (!equalize(f, x)) return 0;

  double threshold = 2.0 * f->level_scale;
  for (int q = 0; q < f->lanes; q++) {
    double sum = f->equalized[q];
    int    decided;
    if (sum < -threshold)
      decided = 0;
    else if (sum < 0.0)
      decided = 1;
    else if (sum < threshold)
      decided = 2;
    else
      decided = 3;

    int decoded = decode(f, decided, &f->previous_level);
    if (y) y[q] = sum;
    if (level) level[q] = decided;
    if (bits) bits[q] = decoded;
  }
  return 1;
}

// -----------------------------------------------------------------------------
// Level table
// -----------------------------------------------------------------------------
void dm_float_set_levels(dm_float_t *f, const double *table) {
  memcpy(f->levels, table, sizeof(f->levels));
}

void dm_float_get_levels(const dm_float_t *f, double *table) {
  memcpy(table, f->levels, sizeof(f->levels));
}

void dm_float_train_clear(dm_float_t *f) {
  memset(f->train_sum, 0, sizeof(f->train_sum));
  memset(f->train_count, 0, sizeof(f->train_count));
}

void dm_float_train(dm_float_t *f, const double *y, const int *symbol, int previous, int count) {
  for (int i = 0; i < count; i++) {
    int index = 4 * (symbol[i] & 3) + (previous & 3);
    f->train_sum[index] += y[i];
    f->train_count[index]++;
    previous = symbol[i];
  }
}

int dm_float_train_apply(dm_float_t *f) {
  int empty = 0;
  for (int i = 0; i < DM_FLOAT_LEVELS; i++) {
    if (f->train_count[i])
      f->levels[i] = f->train_sum[i] / (double)f->train_count[i];
    else
      empty++;
  }
  return empty;
}

// -----------------------------------------------------------------------------
// MLSE receiver
// -----------------------------------------------------------------------------
int dm_float_delay(const dm_float_t *f) { return f->delay; }

static void add_compare_select(dm_float_t *f, int64_t symbol, double y) {
  int64_t  slot     = (symbol % f->ring_symbols) * STATES;
  uint8_t *decision = f->survivor + slot;
  double   next[STATES];
  for (int a = 0; a < STATES; a++) {
    double best   = DBL_MAX;
    double second = DBL_MAX;
    int    winner = 0;
    for (int from = 0; from < STATES; from++) {
      double error     = y - f->levels[4 * a + from];
      double candidate = f->metric[from] + error * error;
      if (candidate < best) {
        second = best;
        best   = candidate;
        winner = from;
      } else if (candidate < second) {
        second = candidate;
      }
    }
    next[a]          = best;
    decision[a]      = (uint8_t)winner;
    f->gap[slot + a] = (float)(second - best);
  }

  // Keep the metrics near zero so their precision does not drain away
  double lowest = fmin(fmin(next[0], next[1]), fmin(next[2], next[3]));
  for (int a = 0; a < STATES; a++) f->metric[a] = next[a] - lowest;
}

// The traceback starts in the best state after the newest symbol and runs
// back through the delay vectors to the vector it decides.
static void trace_back(dm_float_t *f, int64_t newest, int64_t first, int count) {
  int state = 0;
  for (int a = 1; a < STATES; a++)
    if (f->metric[a] < f->metric[state]) state = a;

  for (int64_t s = newest; s >= first; s--) {
    int64_t slot = (s % f->ring_symbols) * STATES + state;
    if (s < first + count) {
      f->detected[s - first] = state;
      f->margin[s - first]   = f->gap[slot];
    }
    state = f->survivor[slot];
  }
}

void dm_float_margins(const dm_float_t *f, double *margin) {
  memcpy(margin, f->margin, (size_t)f->lanes * sizeof(double));
}

int dm_float_mlse_step(dm_float_t *f, const double *x, double *y, int64_t *decided, int *level,
                       int *bits) {
  int lanes = f->lanes;
  if (!equalize(f, x)) return 0;
  if (y) memcpy(y, f->equalized, (size_t)lanes * sizeof(double));

  int64_t vector = f->vectors - 2;
  int64_t base   = vector * lanes;
  for (int q = 0; q < lanes; q++) add_compare_select(f, base + q, f->equalized[q]);
  if (vector < f->delay) return 1;

  int64_t target = vector - f->delay;
  trace_back(f, base + lanes - 1, target * lanes, lanes);
  for (int q = 0; q < lanes; q++) {
    int decoded = decode(f, f->detected[q], &f->previous_detected);
    if (level) level[q] = f->detected[q];
    if (bits) bits[q] = decoded;
  }
  if (decided) *decided = target;
  return 2;
}

// -----------------------------------------------------------------------------
// Eight-state MLSE receiver
// -----------------------------------------------------------------------------
int dm_float_design2(dm_float_t *f, const dm_chan_t *c, int cursor, double alpha, double beta) {
  double coef[DM_CHAN_TAPS];
  double table[DM_FLOAT_LEVELS64];
  double scale;
  if (dm_chan_design_target2_real(c, cursor, alpha, beta, coef, &scale)) return -1;
  if (dm_chan_design_levels64(c, cursor, coef, table)) return -1;
  dm_float_set_ffe(f, cursor, coef, scale);
  dm_float_set_levels64(f, table);
  return 0;
}

void dm_float_set_levels64(dm_float_t *f, const double *table) {
  memcpy(f->levels64, table, sizeof(f->levels64));
}

void dm_float_set_metric(dm_float_t *f, int form) { f->metric_form = form; }

static double branch_metric(const dm_float_t *f, double y, double level) {
  double error = y - level;
  return f->metric_form == DM_FLOAT_METRIC_ABSOLUTE ? fabs(error) : error * error;
}

// State s = 2a + u holds a[n] = a and the subset u of a[n-1]. Candidate
// k = 2m + t comes from p = 4m + 2u + t, whose member bit completes a[n-2].
static void add_compare_select8(dm_float_t *f, int64_t symbol, double y) {
  uint8_t *decision = f->survivor8 + (symbol % f->ring_symbols) * STATES8;
  double   next[STATES8];
  uint8_t  member[STATES8];
  for (int s = 0; s < STATES8; s++) {
    int    a      = s >> 1;
    int    u      = s & 1;
    double best   = DBL_MAX;
    int    winner = 0;
    for (int k = 0; k < 4; k++) {
      int    p         = 4 * (k >> 1) + 2 * u + (k & 1);
      int    previous  = 2 * (k >> 1) + u;
      int    before    = 2 * f->member8[p] + (k & 1);
      double candidate = f->metric8[p] + branch_metric(f, y, f->levels64[16 * a + 4 * previous + before]);
      if (candidate < best) {
        best   = candidate;
        winner = k;
      }
    }
    next[s]     = best;
    member[s]   = (uint8_t)(winner >> 1);
    decision[s] = (uint8_t)winner;
  }

  double lowest = next[0];
  for (int s = 1; s < STATES8; s++) lowest = fmin(lowest, next[s]);
  for (int s = 0; s < STATES8; s++) f->metric8[s] = next[s] - lowest;
  memcpy(f->member8, member, sizeof(member));
}

static void trace_back8(dm_float_t *f, int64_t newest, int64_t first, int count) {
  int state = 0;
  for (int s = 1; s < STATES8; s++)
    if (f->metric8[s] < f->metric8[state]) state = s;

  for (int64_t n = newest; n >= first; n--) {
    int k = f->survivor8[(n % f->ring_symbols) * STATES8 + state];
    if (n < first + count) f->detected[n - first] = state >> 1;
    state = 4 * (k >> 1) + 2 * (state & 1) + (k & 1);
  }
}

int dm_float_mlse8_step(dm_float_t *f, const double *x, double *y, int64_t *decided, int *level,
                        int *bits) {
  int lanes = f->lanes;
  if (!equalize(f, x)) return 0;
  if (y) memcpy(y, f->equalized, (size_t)lanes * sizeof(double));

  int64_t vector = f->vectors - 2;
  int64_t base   = vector * lanes;
  for (int q = 0; q < lanes; q++) add_compare_select8(f, base + q, f->equalized[q]);
  if (vector < f->delay) return 1;

  int64_t target = vector - f->delay;
  trace_back8(f, base + lanes - 1, target * lanes, lanes);
  for (int q = 0; q < lanes; q++) {
    int decoded = decode(f, f->detected[q], &f->previous_detected);
    if (level) level[q] = f->detected[q];
    if (bits) bits[q] = decoded;
  }
  if (decided) *decided = target;
  return 2;
}

// -----------------------------------------------------------------------------
// BER runs
// -----------------------------------------------------------------------------
#define BER_LANES   224
#define BER_WARMUP  4

static int popcount2(int v) { return (v & 1) + ((v >> 1) & 1); }

static dm_float_t *open_run(int profile, uint32_t seed, double snr_db, int cursor, double alpha,
                            int precoder, dm_chan_t **channel) {
  dm_chan_t  *c = dm_chan_create(profile, seed, BER_LANES);
  dm_float_t *f = dm_float_create(BER_LANES);

  *channel = NULL;
  if (!c || !f || cursor < 0 || cursor >= DM_CHAN_TAPS) goto fail;
  dm_chan_set_snr_db(c, snr_db);
  dm_chan_set_precoder(c, precoder);
  dm_float_set_precoder(f, precoder);
  if (dm_float_design(f, c, cursor, alpha)) goto fail;
  *channel = c;
  return f;

fail:
  dm_chan_free(c);
  dm_float_free(f);
  return NULL;
}

double dm_float_ber(int profile, uint32_t seed, double snr_db, int cursor, int precoder,
                    int64_t symbols) {
  dm_chan_t  *c;
  dm_float_t *f = open_run(profile, seed, snr_db, cursor, 0.0, precoder, &c);
  if (!f || symbols <= 0) {
    dm_chan_free(c);
    dm_float_free(f);
    return -1.0;
  }

  int8_t  samples[BER_LANES];
  double  analog[BER_LANES];
  int     bits[BER_LANES];
  int64_t vectors = (symbols + BER_LANES - 1) / BER_LANES + BER_WARMUP + 1;
  int64_t errors  = 0;
  int64_t counted = 0;
  for (int64_t v = 0; v < vectors; v++) {
    dm_chan_step(c, 0, NULL, samples);
    dm_chan_last_analog(c, analog);
    if (!dm_float_step(f, analog, NULL, NULL, bits) || v - 1 < BER_WARMUP) continue;
    for (int q = 0; q < BER_LANES; q++) {
      int64_t n = (v - 1) * BER_LANES + q;
      errors += popcount2(bits[q] ^ dm_chan_tx_bits(c, n));
      counted += 2;
    }
  }
  dm_chan_free(c);
  dm_float_free(f);
  return (double)errors / (double)counted;
}

double dm_float_find_snr(int profile, uint32_t seed, int cursor, int precoder, double target_ber,
                         int64_t symbols) {
  double low  = 5.0;
  double high = 40.0;
  if (target_ber <= 0.0) return -1.0;
  while (high - low > 0.05) {
    double middle = 0.5 * (low + high);
    double ber    = dm_float_ber(profile, seed, middle, cursor, precoder, symbols);
    if (ber < 0.0) return -1.0;
    if (ber > target_ber)
      low = middle;
    else
      high = middle;
  }
  return 0.5 * (low + high);
}

double dm_float_mlse_ber(int profile, uint32_t seed, double snr_db, int cursor, double alpha,
                         int precoder, int64_t train, int64_t symbols) {
  dm_chan_t  *c;
  dm_float_t *f = open_run(profile, seed, snr_db, cursor, alpha, precoder, &c);
  if (!f || symbols <= 0 || train < 0) {
    dm_chan_free(c);
    dm_float_free(f);
    return -1.0;
  }

  int8_t  samples[BER_LANES];
  double  analog[BER_LANES];
  double  y[BER_LANES];
  int     sent[BER_LANES];
  int     bits[BER_LANES];
  int64_t decided;

  // Training on the transmitted symbols
  int64_t train_vectors = train ? (train + BER_LANES - 1) / BER_LANES + 1 : 0;
  dm_float_train_clear(f);
  for (int64_t v = 0; v < train_vectors; v++) {
    dm_chan_step(c, 0, NULL, samples);
    dm_chan_last_analog(c, analog);
    if (!dm_float_step(f, analog, y, NULL, NULL)) continue;
    int64_t first = (v - 1) * BER_LANES;
    for (int q = 0; q < BER_LANES; q++) sent[q] = dm_chan_tx_symbol(c, first + q);
    dm_float_train(f, y, sent, first ? dm_chan_tx_symbol(c, first - 1) : 0, BER_LANES);
  }
  if (train) dm_float_train_apply(f);

  // Detection, restarted so no decision uses the nominal table
  dm_float_reset(f);
  int64_t start   = train_vectors;
  int64_t vectors = (symbols + BER_LANES - 1) / BER_LANES + BER_WARMUP + f->delay + 1;
  int64_t errors  = 0;
  int64_t counted = 0;
  for (int64_t v = 0; v < vectors; v++) {
    dm_chan_step(c, 0, NULL, samples);
    dm_chan_last_analog(c, analog);
    if (dm_float_mlse_step(f, analog, NULL, &decided, NULL, bits) < 2 || decided < BER_WARMUP)
      continue;
    for (int q = 0; q < BER_LANES; q++) {
      int64_t n = (start + decided) * BER_LANES + q;
      errors += popcount2(bits[q] ^ dm_chan_tx_bits(c, n));
      counted += 2;
    }
  }
  dm_chan_free(c);
  dm_float_free(f);
  return (double)errors / (double)counted;
}

double dm_float_mlse8_ber(int profile, uint32_t seed, double snr_db, int cursor, double alpha,
                          double beta, int form, int precoder, int64_t symbols) {
  dm_chan_t  *c = dm_chan_create(profile, seed, BER_LANES);
  dm_float_t *f = dm_float_create(BER_LANES);
  if (!c || !f || symbols <= 0 || cursor < 0 || cursor >= DM_CHAN_TAPS) goto fail;
  dm_chan_set_snr_db(c, snr_db);
  dm_chan_set_precoder(c, precoder);
  dm_float_set_precoder(f, precoder);
  dm_float_set_metric(f, form);
  if (dm_float_design2(f, c, cursor, alpha, beta)) goto fail;

  int8_t  samples[BER_LANES];
  double  analog[BER_LANES];
  int     bits[BER_LANES];
  int64_t decided;
  int64_t vectors = (symbols + BER_LANES - 1) / BER_LANES + BER_WARMUP + f->delay + 1;
  int64_t errors  = 0;
  int64_t counted = 0;
  for (int64_t v = 0; v < vectors; v++) {
    dm_chan_step(c, 0, NULL, samples);
    dm_chan_last_analog(c, analog);
    if (dm_float_mlse8_step(f, analog, NULL, &decided, NULL, bits) < 2 || decided < BER_WARMUP)
      continue;
    for (int q = 0; q < BER_LANES; q++) {
      errors += popcount2(bits[q] ^ dm_chan_tx_bits(c, decided * BER_LANES + q));
      counted += 2;
    }
  }
  dm_chan_free(c);
  dm_float_free(f);
  return (double)errors / (double)counted;

fail:
  dm_chan_free(c);
  dm_float_free(f);
  return -1.0;
}
