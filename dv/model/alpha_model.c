// =============================================================================
// alpha_model.c : BER against alpha and sampling phase
// =============================================================================
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dm_chan.h"
#include "dm_float.h"

#define LANES          224
#define CURSOR         8
#define TAPS           DM_CHAN_TAPS
#define WARMUP         4
#define TRAIN          400000
#define SYMBOLS        2000000
#define FINE_SYMBOLS   6000000
#define COARSE_STEPS   32
#define FINE_STEP      (1.0 / 128.0)
#define FINE_HALF      12
#define PHASE_STEPS    32
#define REST_STEPS     8
#define THRESHOLDS     3
#define REGRESSORS     (TAPS + 2)
#define SYMBOL_POWER   5.0

static const double thresholds[THRESHOLDS] = {0.125, 0.5, 2.0};

static double level(int symbol) { return 2.0 * (symbol & 3) - 3.0; }

static int popcount2(int v) { return (v & 1) + ((v >> 1) & 1); }

static void fail(const char *message) {
  fprintf(stderr, "alpha_model: %s\n", message);
  exit(1);
}

// -----------------------------------------------------------------------------
// Captured channel
// -----------------------------------------------------------------------------
typedef struct {
  int64_t  count;
  double  *x;
  uint8_t *a;
} capture_t;

// Every capture uses the profile's own seed at pi code 0, so captures at
// different phases and runs at different alpha see the same data and noise.
static void capture(int profile, double snr_db, double phase, int64_t symbols, capture_t *cap) {
  dm_chan_t *c = dm_chan_create(profile, 0, LANES);
  if (!c) fail("cannot open the channel");
  dm_chan_set_snr_db(c, snr_db);
  dm_chan_set_phase_offset(c, phase);

  int64_t vectors = (symbols + LANES - 1) / LANES;
  cap->count = vectors * LANES;
  cap->x     = (double *)malloc((size_t)cap->count * sizeof(double));
  cap->a     = (uint8_t *)malloc((size_t)cap->count);
  if (!cap->x || !cap->a) fail("out of memory");

  int8_t samples[LANES];
  for (int64_t v = 0; v < vectors; v++) {
    dm_chan_step(c, 0, NULL, samples);
    dm_chan_last_analog(c, cap->x + v * LANES);
    for (int q = 0; q < LANES; q++) {
      int symbol = dm_chan_tx_symbol(c, v * LANES + q);
      if (symbol < 0) fail("transmitted symbol left the history");
      cap->a[v * LANES + q] = (uint8_t)symbol;
    }
  }
  dm_chan_free(c);
}

static void release(capture_t *cap) {
  free(cap->x);
  free(cap->a);
  memset(cap, 0, sizeof(*cap));
}

static double equalize(const capture_t *cap, int64_t n, const double *coef) {
  const double *centre = cap->x + n + CURSOR;
  double        sum    = 0.0;
  for (int k = 0; k < TAPS; k++) sum += coef[k] * centre[-k];
  return sum;
}

// -----------------------------------------------------------------------------
// Designs
// -----------------------------------------------------------------------------
typedef struct {
  double coef[TAPS];
  double scale;
  double alpha;
  double table[DM_FLOAT_LEVELS];
} design_t;

// Analytic MMSE design of the double-precision receiver at pi code 0
static void design_model(int profile, double snr_db, double alpha, design_t *d) {
  dm_chan_t *c = dm_chan_create(profile, 0, LANES);
  if (!c) fail("cannot open the channel");
  dm_chan_set_snr_db(c, snr_db);
  if (dm_chan_design_target_real(c, CURSOR, alpha, d->coef, &d->scale) ||
      dm_chan_design_levels(c, CURSOR, d->coef, d->table))
    fail("model design failed");
  d->alpha = alpha;
  dm_chan_free(c);
}

// Second moments of z = (x[n + C - k] for every tap k, a[n], a[n - 1]) over a
// segment, so every least-squares design at one phase is a small solve
typedef struct {
  double gram[REGRESSORS * REGRESSORS];
  int64_t count;
} moments_t;

static void accumulate(const capture_t *cap, int64_t first, int64_t count, moments_t *m) {
  memset(m, 0, sizeof(*m));
  double z[REGRESSORS];
  for (int64_t n = first; n < first + count; n++) {
    for (int k = 0; k < TAPS; k++) z[k] = cap->x[n + CURSOR - k];
    z[TAPS]     = level(cap->a[n]);
    z[TAPS + 1] = level(cap->a[n - 1]);
    for (int i = 0; i < REGRESSORS; i++)
      for (int j = 0; j <= i; j++) m->gram[i * REGRESSORS + j] += z[i] * z[j];
  }
  for (int i = 0; i < REGRESSORS; i++)
    for (int j = 0; j <= i; j++) {
      m->gram[i * REGRESSORS + j] /= (double)count;
      m->gram[j * REGRESSORS + i] = m->gram[i * REGRESSORS + j];
    }
  m->count = count;
}

static double moment(const moments_t *m, int i, int j) { return m->gram[i * REGRESSORS + j]; }

// Cholesky solve of a x = b, a overwritten
static int solve(double *a, double *b, int size) {
  for (int i = 0; i < size; i++) {
    for (int j = 0; j <= i; j++) {
      double sum = a[i * size + j];
      for (int k = 0; k < j; k++) sum -= a[i * size + k] * a[j * size + k];
      if (i == j) {
        if (sum <= 0.0) return -1;
        a[i * size + i] = sqrt(sum);
      } else {
        a[i * size + j] = sum / a[j * size + j];
      }
    }
  }
  for (int i = 0; i < size; i++) {
    double sum = b[i];
    for (int k = 0; k < i; k++) sum -= a[i * size + k] * b[k];
    b[i] = sum / a[i * size + i];
  }
  for (int i = size - 1; i >= 0; i--) {
    double sum = b[i];
    for (int k = i + 1; k < size; k++) sum -= a[k * size + i] * b[k];
    b[i] = sum / a[i * size + i];
  }
  return 0;
}

// Wiener filter for the target a[n] + alpha a[n - 1], normalised to a unit
// main tap as the model design is
static void design_wiener(const moments_t *m, double alpha, design_t *d) {
  double matrix[TAPS * TAPS];
  double vector[TAPS];
  for (int i = 0; i < TAPS; i++) {
    for (int j = 0; j < TAPS; j++) matrix[i * TAPS + j] = moment(m, i, j);
    vector[i] = moment(m, i, TAPS) + alpha * moment(m, i, TAPS + 1);
  }
  if (solve(matrix, vector, TAPS)) fail("Wiener design failed");
  for (int k = 0; k < TAPS; k++) d->coef[k] = vector[k] / vector[CURSOR];

  double cross = 0.0, power = 1.0 + alpha * alpha;
  for (int k = 0; k < TAPS; k++)
    cross += d->coef[k] * (moment(m, k, TAPS) + alpha * moment(m, k, TAPS + 1));
  d->scale = cross / (SYMBOL_POWER * power);
  d->alpha = alpha;
}

// Least squares as the adaptation loop sees it: the main tap at 1 and the
// first precursor tap at held (free when held is NAN), the other taps and L
// free against
// L (a[n] + alpha a[n - 1]). With alpha below 0 the weight M of a[n - 1] is
// free as well and alpha comes out as M / L. Returns the mean square error.
static double design_lane(const moments_t *m, double held, double alpha, design_t *d) {
  int free_alpha = alpha < 0.0;
  int index[REGRESSORS];
  int size = 0;
  int hold_precursor = !isnan(held);
  for (int k = 0; k < TAPS; k++)
    if (k != CURSOR && (k != CURSOR - 1 || !hold_precursor)) index[size++] = k;
  int taps = size;
  index[size++] = TAPS;
  if (free_alpha) index[size++] = TAPS + 1;

  // row r = (x of the free taps, -t), fixed part f = x[n] + held x[n + 1]
  double weight[REGRESSORS] = {0};
  weight[CURSOR]     = 1.0;
  weight[CURSOR - 1] = hold_precursor ? held : 0.0;

  double matrix[REGRESSORS * REGRESSORS];
  double vector[REGRESSORS];
  for (int i = 0; i < size; i++) {
    double sign_i = i >= taps ? -1.0 : 1.0;
    for (int j = 0; j < size; j++) {
      double sign_j = j >= taps ? -1.0 : 1.0;
      double value  = moment(m, index[i], index[j]);
      if (!free_alpha && i >= taps && j >= taps)
        value = moment(m, TAPS, TAPS) + 2.0 * alpha * moment(m, TAPS, TAPS + 1) +
                alpha * alpha * moment(m, TAPS + 1, TAPS + 1);
      else if (!free_alpha && i >= taps)
        value = moment(m, TAPS, index[j]) + alpha * moment(m, TAPS + 1, index[j]);
      else if (!free_alpha && j >= taps)
        value = moment(m, index[i], TAPS) + alpha * moment(m, index[i], TAPS + 1);
      matrix[i * size + j] = sign_i * sign_j * value;
    }
    double cross = 0.0;
    for (int k = 0; k < TAPS; k++) {
      if (weight[k] == 0.0) continue;
      double value = moment(m, index[i], k);
      if (!free_alpha && i >= taps) value = moment(m, TAPS, k) + alpha * moment(m, TAPS + 1, k);
      cross += weight[k] * value;
    }
    vector[i] = -sign_i * cross;
  }
  if (solve(matrix, vector, size)) fail("lane design failed");

  memcpy(d->coef, weight, sizeof(d->coef));
  for (int i = 0; i < taps; i++) d->coef[index[i]] = vector[i];
  d->scale = vector[taps];
  d->alpha = free_alpha ? vector[taps + 1] / vector[taps] : alpha;

  // error power from the moments, e = sum c x - L a - M a'
  double full[REGRESSORS];
  for (int k = 0; k < TAPS; k++) full[k] = d->coef[k];
  full[TAPS]     = -d->scale;
  full[TAPS + 1] = -d->scale * d->alpha;
  double error = 0.0;
  for (int i = 0; i < REGRESSORS; i++)
    for (int j = 0; j < REGRESSORS; j++) error += full[i] * full[j] * moment(m, i, j);
  return error;
}

// Error power of the lane design in dB relative to one LSB squared
static double lane_error_db(const moments_t *m, double held, double alpha) {
  design_t d;
  return 10.0 * log10(design_lane(m, held, alpha, &d));
}

// Level table as the estimator learns it, the mean y of every pair
static void train_table(const capture_t *cap, int64_t first, int64_t count, design_t *d) {
  double  sum[DM_FLOAT_LEVELS]   = {0};
  int64_t seen[DM_FLOAT_LEVELS]  = {0};
  for (int64_t n = first; n < first + count; n++) {
    int index = 4 * cap->a[n] + cap->a[n - 1];
    sum[index] += equalize(cap, n, d->coef);
    seen[index]++;
  }
  for (int i = 0; i < DM_FLOAT_LEVELS; i++) {
    if (!seen[i]) fail("level pair never seen in training");
    d->table[i] = sum[i] / (double)seen[i];
  }
}

// -----------------------------------------------------------------------------
// Clock recovery detectors
// -----------------------------------------------------------------------------
// Mueller-Muller y[n] d[n-1] - y[n-1] d[n] over a segment, in units of L
// squared, with d on the target levels L (a + alpha a'), on the plain
// decisions L a and on the level table
typedef struct {
  double target;
  double plain;
  double table;
} detector_t;

static void detect_phase(const capture_t *cap, int64_t first, int64_t count, const design_t *d,
                         detector_t *out) {
  double target = 0.0, plain = 0.0, table = 0.0;
  double y_prev = equalize(cap, first - 1, d->coef);
  for (int64_t n = first; n < first + count; n++) {
    double y  = equalize(cap, n, d->coef);
    double a0 = level(cap->a[n]), a1 = level(cap->a[n - 1]), a2 = level(cap->a[n - 2]);
    target += y * d->scale * (a1 + d->alpha * a2) - y_prev * d->scale * (a0 + d->alpha * a1);
    plain += y * d->scale * a1 - y_prev * d->scale * a0;
    table += y * d->table[4 * cap->a[n - 1] + cap->a[n - 2]] -
             y_prev * d->table[4 * cap->a[n] + cap->a[n - 1]];
    y_prev = y;
  }
  double norm = (double)count * d->scale * d->scale;
  out->target = target / norm;
  out->plain  = plain / norm;
  out->table  = table / norm;
}

// -----------------------------------------------------------------------------
// MLSE runs
// -----------------------------------------------------------------------------
typedef struct {
  double  ber;
  double  mse;
  double  low[THRESHOLDS];
  int64_t symbols;
} score_t;

// Full-length Viterbi over vectors first to first + vectors - 1 on the
// design's table. The MSE is against the target L (a + alpha a').
static void run_mlse(const capture_t *cap, int64_t first, int64_t vectors, const design_t *d,
                     score_t *score) {
  dm_float_t *f = dm_float_create(LANES);
  if (!f) fail("cannot open the receiver");
  dm_float_set_ffe(f, CURSOR, d->coef, d->scale);
  dm_float_set_levels(f, d->table);
  dm_float_reset(f);

  double  y[LANES], margin[LANES];
  int     detected[LANES];
  int64_t decided, errors = 0, symbols = 0, low[THRESHOLDS] = {0};
  double  square = 0.0;
  int64_t squares = 0;
  double  unit = d->scale * d->scale;
  for (int64_t v = first; v < first + vectors; v++) {
    int status = dm_float_mlse_step(f, cap->x + v * LANES, y, &decided, detected, NULL);
    if (status >= 1 && v - 1 - first >= WARMUP) {
      int64_t base = (v - 1) * LANES;
      for (int q = 0; q < LANES; q++) {
        double e = y[q] - d->scale * (level(cap->a[base + q]) + d->alpha * level(cap->a[base + q - 1]));
        square += e * e;
      }
      squares += LANES;
    }
    if (status < 2 || decided < WARMUP) continue;
    dm_float_margins(f, margin);
    int64_t base = (first + decided) * LANES;
    for (int q = 0; q < LANES; q++) {
      errors += popcount2(dm_chan_gray_decode(detected[q]) ^ dm_chan_gray_decode(cap->a[base + q]));
      for (int t = 0; t < THRESHOLDS; t++) low[t] += margin[q] < thresholds[t] * unit;
    }
    symbols += LANES;
  }
  dm_float_free(f);
  if (!symbols || !squares) fail("no decisions counted");
  score->ber     = (double)errors / (2.0 * (double)symbols);
  score->mse     = square / (double)squares / unit;
  score->symbols = symbols;
  for (int t = 0; t < THRESHOLDS; t++) score->low[t] = (double)low[t] / (double)symbols;
}

// -----------------------------------------------------------------------------
// Sign-error LMS
// -----------------------------------------------------------------------------
// The FFE taps other than the main tap and the first precursor adapt by sign
// error on every symbol, L by sign-sign, and alpha by one of two rules:
// the gradient rule steps with sign(e[n]) sign(a[n-1]), the error-sign rule
// of the bit-true loops steps up when e[n] and e[n-1] differ in sign. Decisions
// are the transmitted symbols. Each pass quarters the steps, and the rest
// point is the mean alpha over the last pass.
#define LMS_PASSES     3
#define LMS_TAP_STEP   2e-6
#define LMS_SCALE_STEP 2e-4
#define LMS_ALPHA_STEP 4e-5

enum { RULE_GRADIENT, RULE_ERROR_SIGN };

static double sign_of(double v) { return v > 0.0 ? 1.0 : (v < 0.0 ? -1.0 : 0.0); }

static double lms_rest(const capture_t *cap, const design_t *start, int rule) {
  design_t d = *start;
  double   tap_step = LMS_TAP_STEP, scale_step = LMS_SCALE_STEP * d.scale;
  double   alpha_step = LMS_ALPHA_STEP, mean = 0.0;
  int64_t  first = 64, last = cap->count - 64;

  for (int pass = 0; pass < LMS_PASSES; pass++) {
    double  sum = 0.0;
    double  e_prev = 0.0;
    for (int64_t n = first; n < last; n++) {
      double a0 = level(cap->a[n]), a1 = level(cap->a[n - 1]);
      double t  = a0 + d.alpha * a1;
      double e  = equalize(cap, n, d.coef) - d.scale * t;
      double s  = sign_of(e);
      const double *centre = cap->x + n + CURSOR;
      for (int k = 0; k < TAPS; k++)
        if (k != CURSOR && k != CURSOR - 1) d.coef[k] -= tap_step * s * centre[-k];
      d.scale += scale_step * s * sign_of(t);
      if (rule == RULE_GRADIENT)
        d.alpha += alpha_step * s * sign_of(a1);
      else
        d.alpha -= alpha_step * s * sign_of(e_prev);
      d.alpha = fmin(fmax(d.alpha, 0.0), 1.0);
      e_prev = e;
      sum += d.alpha;
    }
    mean = sum / (double)(last - first);
    tap_step /= 4.0;
    scale_step /= 4.0;
    alpha_step /= 4.0;
  }
  return mean;
}

// -----------------------------------------------------------------------------
// Curve helpers
// -----------------------------------------------------------------------------
// Vertex of the least-squares parabola through (u, log v), clamped to the
// points given
static double vertex(const double *u, const double *v, int count) {
  double s[5] = {0}, t[3] = {0};
  for (int i = 0; i < count; i++) {
    double w = log(fmax(v[i], 1e-12)), p = 1.0;
    for (int k = 0; k < 5; k++) {
      if (k < 3) t[k] += p * w;
      s[k] += p;
      p *= u[i];
    }
  }
  double a[9] = {s[0], s[1], s[2], s[1], s[2], s[3], s[2], s[3], s[4]};
  double b[3] = {t[0], t[1], t[2]};

  // Gaussian elimination, the system is tiny and well scaled near the minimum
  for (int i = 0; i < 3; i++)
    for (int r = i + 1; r < 3; r++) {
      double q = a[r * 3 + i] / a[i * 3 + i];
      for (int c = i; c < 3; c++) a[r * 3 + c] -= q * a[i * 3 + c];
      b[r] -= q * b[i];
    }
  double c2 = b[2] / a[8];
  double c1 = (b[1] - a[5] * c2) / a[4];
  int    low = 0;
  for (int i = 1; i < count; i++)
    if (v[i] < v[low]) low = i;
  if (c2 <= 0.0) return u[low];
  double x = -c1 / (2.0 * c2);
  return fmin(fmax(x, u[0]), u[count - 1]);
}

// Stable zero of a detector, sign + to - as the phase grows, nearest the
// middle of the grid. Returns NAN when there is none.
static double rest_of(const double *phase, const double *value, int count) {
  double best = NAN;
  for (int i = 0; i + 1 < count; i++) {
    if (!(value[i] >= 0.0 && value[i + 1] < 0.0)) continue;
    double x = phase[i] + (phase[i + 1] - phase[i]) * value[i] / (value[i] - value[i + 1]);
    if (isnan(best) || fabs(x) < fabs(best)) best = x;
  }
  return best;
}

// Log-linear interpolation in a curve sorted by u
static double interpolate(const double *u, const double *v, int count, double x) {
  if (x <= u[0]) return v[0];
  for (int i = 0; i + 1 < count; i++)
    if (x <= u[i + 1]) {
      double w = (x - u[i]) / (u[i + 1] - u[i]);
      return exp((1.0 - w) * log(fmax(v[i], 1e-12)) + w * log(fmax(v[i + 1], 1e-12)));
    }
  return v[count - 1];
}

// -----------------------------------------------------------------------------
// Alpha dither on low-margin decisions
// -----------------------------------------------------------------------------
// A free-running channel and receiver. Every step counts low-margin
// decisions over DITHER_HALF vectors at alpha + delta and then at
// alpha - delta, with the model design of each, and moves alpha by
// DITHER_MOVE toward the lower count (no move on a tie). The first vectors
// after a design change are not counted, because their survivors still hold
// metrics of the other design.
#define DITHER_HALF    1000
#define DITHER_SETTLE  4
#define DITHER_DELTA   (1.0 / 16.0)
#define DITHER_MOVE    (1.0 / 64.0)
#define DITHER_STEPS   80

static int64_t dither_count(dm_chan_t *c, dm_float_t *f, int profile, double snr_db, double alpha,
                            double threshold) {
  design_t d;
  int8_t   samples[LANES];
  double   analog[LANES], margin[LANES];
  int64_t  decided, count = 0;
  design_model(profile, snr_db, fmin(fmax(alpha, 0.0), 1.0), &d);
  dm_float_set_ffe(f, CURSOR, d.coef, d.scale);
  dm_float_set_levels(f, d.table);
  for (int v = 0; v < DITHER_HALF + DITHER_SETTLE; v++) {
    dm_chan_step(c, 0, NULL, samples);
    dm_chan_last_analog(c, analog);
    if (dm_float_mlse_step(f, analog, NULL, &decided, NULL, NULL) < 2 || v < DITHER_SETTLE) continue;
    dm_float_margins(f, margin);
    for (int q = 0; q < LANES; q++) count += margin[q] < threshold * d.scale * d.scale;
  }
  return count;
}

// Returns the mean alpha over the second half of the steps, and the step
// after which alpha first came within DITHER_DELTA of target
static double dither_rest(int profile, double snr_db, double threshold, double target,
                          int *arrival) {
  dm_chan_t  *c = dm_chan_create(profile, 0, LANES);
  dm_float_t *f = dm_float_create(LANES);
  if (!c || !f) fail("cannot open the dither run");
  dm_chan_set_snr_db(c, snr_db);

  double alpha = 0.0, sum = 0.0;
  *arrival = -1;
  for (int step = 0; step < DITHER_STEPS; step++) {
    int64_t up   = dither_count(c, f, profile, snr_db, alpha + DITHER_DELTA, threshold);
    int64_t down = dither_count(c, f, profile, snr_db, alpha - DITHER_DELTA, threshold);
    if (up < down) alpha += DITHER_MOVE;
    if (down < up) alpha -= DITHER_MOVE;
    alpha = fmin(fmax(alpha, 0.0), 1.0);
    if (*arrival < 0 && fabs(alpha - target) <= DITHER_DELTA) *arrival = step + 1;
    if (step >= DITHER_STEPS / 2) sum += alpha;
  }
  dm_float_free(f);
  dm_chan_free(c);
  return sum / (DITHER_STEPS - DITHER_STEPS / 2);
}

// A detector without a stable zero in the sweep prints none
static void print_value(const char *format, double value) {
  if (isnan(value))
    printf(" none");
  else
    printf(format, value);
}

// -----------------------------------------------------------------------------
// One profile
// -----------------------------------------------------------------------------
typedef struct {
  int    profile;
  double snr_db;
  double alpha_point;
} point_t;

static void run_profile(const point_t *p) {
  const char *name = dm_chan_profile_name(p->profile);
  capture_t   cap;
  int64_t     vectors;
  design_t    d;
  score_t     s;

  printf("profile %d %s snr_db %.2f alpha_point %.4f\n", p->profile, name, p->snr_db, p->alpha_point);

  // Alpha at the design phase, model design
  design_t  preset;
  moments_t m;
  design_model(p->profile, p->snr_db, 0.0, &preset);
  double held = preset.coef[CURSOR - 1];
  capture(p->profile, p->snr_db, 0.0, FINE_SYMBOLS + 4 * LANES * 8, &cap);
  accumulate(&cap, 64, TRAIN, &m);
  vectors = (SYMBOLS + LANES - 1) / LANES + WARMUP + 4;
  double coarse_alpha[COARSE_STEPS + 1], coarse_ber[COARSE_STEPS + 1];
  printf("alpha_curve %s columns alpha ber mse_db mse_lane_db low_0.125 low_0.5 low_2\n", name);
  for (int step = 0; step <= COARSE_STEPS; step++) {
    double alpha = (double)step / COARSE_STEPS;
    design_model(p->profile, p->snr_db, alpha, &d);
    run_mlse(&cap, 0, vectors, &d, &s);
    coarse_alpha[step] = alpha;
    coarse_ber[step]   = s.ber;
    printf("alpha_row %s %.4f %.3e %6.2f %6.2f %.3e %.3e %.3e\n", name, alpha, s.ber,
           10.0 * log10(s.mse), lane_error_db(&m, held, alpha), s.low[0], s.low[1], s.low[2]);
    fflush(stdout);
  }

  int low = 0;
  for (int step = 1; step <= COARSE_STEPS; step++)
    if (coarse_ber[step] < coarse_ber[low]) low = step;
  double centre = coarse_alpha[low];
  double fine_alpha[2 * FINE_HALF + 1], fine_ber[2 * FINE_HALF + 1];
  double fine_low[THRESHOLDS][2 * FINE_HALF + 1];
  int    fine = 0;
  vectors = (FINE_SYMBOLS + LANES - 1) / LANES + WARMUP + 4;
  printf("alpha_fine %s columns alpha ber mse_db mse_lane_db low_0.125 low_0.5 low_2\n", name);
  for (int i = -FINE_HALF; i <= FINE_HALF; i++) {
    double alpha = centre + i * FINE_STEP;
    if (alpha < 0.0 || alpha > 1.0) continue;
    design_model(p->profile, p->snr_db, alpha, &d);
    run_mlse(&cap, 0, vectors, &d, &s);
    fine_alpha[fine] = alpha;
    fine_ber[fine]   = s.ber;
    for (int t = 0; t < THRESHOLDS; t++) fine_low[t][fine] = s.low[t];
    fine++;
    printf("fine_row %s %.4f %.3e %6.2f %6.2f %.3e %.3e %.3e\n", name, alpha, s.ber,
           10.0 * log10(s.mse), lane_error_db(&m, held, alpha), s.low[0], s.low[1], s.low[2]);
    fflush(stdout);
  }
  double alpha_ber = vertex(fine_alpha, fine_ber, fine);
  double alpha_low[THRESHOLDS];
  for (int t = 0; t < THRESHOLDS; t++) alpha_low[t] = vertex(fine_alpha, fine_low[t], fine);

  // Minimum-MSE alpha with the main tap at 1 and the first precursor held
  // at the slicer preset, and with only the main tap held
  design_lane(&m, held, -1.0, &d);
  double alpha_mse_lane = d.alpha;
  design_lane(&m, NAN, -1.0, &d);
  double alpha_mse_free = d.alpha;
  design_lane(&m, held, 0.0, &d);
  double alpha_lms_gradient = lms_rest(&cap, &d, RULE_GRADIENT);
  double alpha_lms_error    = lms_rest(&cap, &d, RULE_ERROR_SIGN);
  release(&cap);

  // Sampling phase sweep around the design phase
  int    phases = PHASE_STEPS + 1;
  double phase_at[PHASE_STEPS + 1];
  double rest_target[REST_STEPS + 1][PHASE_STEPS + 1];
  double rest_table[REST_STEPS + 1][PHASE_STEPS + 1];
  double rest_plain[REST_STEPS + 1][PHASE_STEPS + 1];
  double joint[PHASE_STEPS + 1], ber_held[PHASE_STEPS + 1];
  vectors = (SYMBOLS + LANES - 1) / LANES + WARMUP + 4;
  printf("phase_curve %s columns phase ber_free ber_held alpha_mse det_target det_table det_plain\n",
         name);
  for (int i = 0; i < phases; i++) {
    double phase = -0.5 + (double)i / PHASE_STEPS;
    phase_at[i] = phase;
    capture(p->profile, p->snr_db, phase, TRAIN + SYMBOLS + 16 * LANES, &cap);
    accumulate(&cap, 64, TRAIN, &m);
    int64_t first_vector = (TRAIN + 128) / LANES + 1;

    design_wiener(&m, p->alpha_point, &d);
    train_table(&cap, 64, TRAIN, &d);
    run_mlse(&cap, first_vector, vectors, &d, &s);
    double ber_free = s.ber;

    design_lane(&m, held, p->alpha_point, &d);
    train_table(&cap, 64, TRAIN, &d);
    run_mlse(&cap, first_vector, vectors, &d, &s);
    ber_held[i] = s.ber;
    detector_t at_point;
    detect_phase(&cap, 64, TRAIN, &d, &at_point);

    design_lane(&m, held, -1.0, &d);
    train_table(&cap, 64, TRAIN, &d);
    double alpha_mse = d.alpha;
    detector_t at_mse;
    detect_phase(&cap, 64, TRAIN, &d, &at_mse);
    joint[i] = at_mse.target;

    for (int r = 0; r <= REST_STEPS; r++) {
      detector_t det;
      design_lane(&m, held, (double)r / REST_STEPS, &d);
      train_table(&cap, 64, TRAIN, &d);
      detect_phase(&cap, 64, TRAIN, &d, &det);
      rest_target[r][i] = det.target;
      rest_table[r][i]  = det.table;
      rest_plain[r][i]  = det.plain;
    }
    printf("phase_row %s %+.4f %.3e %.3e %.4f %+.4f %+.4f %+.4f\n", name, phase, ber_free,
           ber_held[i], alpha_mse, at_point.target, at_point.table, at_point.plain);
    fflush(stdout);
    release(&cap);
  }

  // Rest phase of each detector against alpha, and the BER there
  printf("rest_curve %s columns alpha phase_target phase_table phase_plain ber_target ber_table "
         "ber_plain\n", name);
  for (int r = 0; r <= REST_STEPS; r++) {
    double alpha = (double)r / REST_STEPS;
    double rest[3] = {rest_of(phase_at, rest_target[r], phases),
                      rest_of(phase_at, rest_table[r], phases),
                      rest_of(phase_at, rest_plain[r], phases)};
    double ber[3] = {NAN, NAN, NAN};
    for (int k = 0; k < 3; k++) {
      if (isnan(rest[k])) continue;
      capture(p->profile, p->snr_db, rest[k], TRAIN + SYMBOLS + 16 * LANES, &cap);
      accumulate(&cap, 64, TRAIN, &m);
      design_lane(&m, held, alpha, &d);
      train_table(&cap, 64, TRAIN, &d);
      run_mlse(&cap, (TRAIN + 128) / LANES + 1, vectors, &d, &s);
      ber[k] = s.ber;
      release(&cap);
    }
    printf("rest_row %s %.4f", name, alpha);
    for (int k = 0; k < 3; k++) print_value(" %+.4f", rest[k]);
    for (int k = 0; k < 3; k++) print_value(" %.3e", ber[k]);
    printf("\n");
    fflush(stdout);
  }

  // Fine phase scan of the held FFE around its best point
  int best_phase = 0;
  for (int i = 1; i < phases; i++)
    if (ber_held[i] < ber_held[best_phase]) best_phase = i;
  double phase_centre = phase_at[best_phase];
  double fine_phase[2 * FINE_HALF + 1], fine_phase_ber[2 * FINE_HALF + 1];
  printf("phase_fine %s columns phase ber_held\n", name);
  for (int i = -FINE_HALF / 2; i <= FINE_HALF / 2; i++) {
    double phase = phase_centre + i / 128.0;
    capture(p->profile, p->snr_db, phase, TRAIN + SYMBOLS + 16 * LANES, &cap);
    accumulate(&cap, 64, TRAIN, &m);
    design_lane(&m, held, p->alpha_point, &d);
    train_table(&cap, 64, TRAIN, &d);
    run_mlse(&cap, (TRAIN + 128) / LANES + 1, vectors, &d, &s);
    fine_phase[i + FINE_HALF / 2]     = phase;
    fine_phase_ber[i + FINE_HALF / 2] = s.ber;
    printf("phase_fine_row %s %+.4f %.3e\n", name, phase, s.ber);
    fflush(stdout);
    release(&cap);
  }
  double phase_ber = vertex(fine_phase, fine_phase_ber, FINE_HALF + 1);

  // Dither on the low-margin rate from alpha 0
  int    arrival[2];
  double alpha_dither[2] = {dither_rest(p->profile, p->snr_db, thresholds[0], alpha_ber, &arrival[0]),
                            dither_rest(p->profile, p->snr_db, thresholds[1], alpha_ber, &arrival[1])};
  printf("dither %s columns threshold rest_alpha arrival_step half_vectors steps\n", name);
  for (int t = 0; t < 2; t++)
    printf("dither_row %s %.3f %.4f %d %d %d\n", name, thresholds[t], alpha_dither[t], arrival[t],
           DITHER_HALF, DITHER_STEPS);

  // BER at each rest alpha, from the alpha curves
  double curve_alpha[COARSE_STEPS + 2 * FINE_HALF + 2], curve_ber[COARSE_STEPS + 2 * FINE_HALF + 2];
  int    points = 0;
  for (int i = 0; i <= COARSE_STEPS; i++) {
    if (coarse_alpha[i] >= fine_alpha[0] && coarse_alpha[i] <= fine_alpha[fine - 1]) continue;
    curve_alpha[points] = coarse_alpha[i];
    curve_ber[points++] = coarse_ber[i];
  }
  for (int i = 0; i < fine; i++) {
    curve_alpha[points] = fine_alpha[i];
    curve_ber[points++] = fine_ber[i];
  }
  for (int i = 1; i < points; i++)
    for (int j = i; j > 0 && curve_alpha[j - 1] > curve_alpha[j]; j--) {
      double u = curve_alpha[j], v = curve_ber[j];
      curve_alpha[j] = curve_alpha[j - 1], curve_ber[j] = curve_ber[j - 1];
      curve_alpha[j - 1] = u, curve_ber[j - 1] = v;
    }
  printf("ber_at %s columns criterion alpha ber\n", name);
  const char *criteria[6] = {"ber", "mse_lane", "lms_gradient", "lms_error_sign", "dither_0.125",
                             "dither_0.5"};
  double rests[6] = {alpha_ber, alpha_mse_lane, alpha_lms_gradient, alpha_lms_error,
                     alpha_dither[0], alpha_dither[1]};
  for (int k = 0; k < 6; k++)
    printf("ber_at_row %s %s %.4f %.3e\n", name, criteria[k], rests[k],
           interpolate(curve_alpha, curve_ber, points, rests[k]));

  // Summary
  double joint_phase = rest_of(phase_at, joint, phases);
  printf("summary_columns alpha_ber alpha_mse_lane alpha_mse_free alpha_lms_gradient "
         "alpha_lms_error_sign gap alpha_low_0.125 alpha_low_0.5 alpha_low_2 phase_best_held "
         "phase_joint_mse\n");
  printf("summary %s %.4f %.4f %.4f %.4f %.4f %+.4f %.4f %.4f %.4f %+.4f", name, alpha_ber,
         alpha_mse_lane, alpha_mse_free, alpha_lms_gradient, alpha_lms_error,
         alpha_ber - alpha_mse_lane, alpha_low[0], alpha_low[1], alpha_low[2], phase_ber);
  print_value(" %+.4f", joint_phase);
  printf("\n");
  fflush(stdout);
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
static int read_point(const char *path, int profile, point_t *p) {
  FILE *file = fopen(path, "r");
  char  line[256], name[64];
  if (!file) return -1;
  while (fgets(line, sizeof(line), file)) {
    int    number;
    double snr, alpha;
    if (line[0] == '#') continue;
    if (sscanf(line, "%d %63s %lf %lf", &number, name, &snr, &alpha) == 4 && number == profile) {
      p->profile     = profile;
      p->snr_db      = snr;
      p->alpha_point = alpha;
      fclose(file);
      return 0;
    }
  }
  fclose(file);
  return -1;
}

int main(int argc, char **argv) {
  if (argc != 3) {
    fprintf(stderr, "usage: alpha_model points-file profile\n");
    return 2;
  }
  point_t p;
  if (read_point(argv[1], atoi(argv[2]), &p)) {
    fprintf(stderr, "alpha_model: no point for profile %s in %s\n", argv[2], argv[1]);
    return 1;
  }
  run_profile(&p);
  return 0;
}
