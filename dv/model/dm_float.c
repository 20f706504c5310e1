// =============================================================================
// dm_float.c : double-precision receiver model
// =============================================================================
#include "dm_float.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "dm_chan.h"

// -----------------------------------------------------------------------------
// Receiver state
// -----------------------------------------------------------------------------
struct dm_float {
  int     lanes;
  int     cursor;
  double  coef[DM_CHAN_TAPS];
  double  level_scale;
  int     precoder;
  int     previous_level;
  int64_t vectors;
  double *window;
};

dm_float_t *dm_float_create(int lanes) {
  if (lanes < DM_CHAN_TAPS || lanes % DM_CHAN_SLICES) return NULL;
  dm_float_t *f = (dm_float_t *)calloc(1, sizeof(*f));
  if (!f) return NULL;
  f->lanes  = lanes;
  f->window = (double *)calloc(3 * (size_t)lanes, sizeof(double));
  if (!f->window) {
    free(f);
    return NULL;
  }
  f->coef[0]     = 1.0;
  f->level_scale = 1.0;
  return f;
}

void dm_float_free(dm_float_t *f) {
  if (!f) return;
  free(f->window);
  free(f);
}

void dm_float_reset(dm_float_t *f) {
  memset(f->window, 0, 3 * (size_t)f->lanes * sizeof(double));
  f->previous_level = 0;
  f->vectors        = 0;
}

void dm_float_set_ffe(dm_float_t *f, int cursor, const double *coef, double level_scale) {
  f->cursor = cursor;
  memcpy(f->coef, coef, sizeof(f->coef));
  f->level_scale = level_scale;
}

void dm_float_set_precoder(dm_float_t *f, int on) { f->precoder = on != 0; }

// -----------------------------------------------------------------------------
// Equalize, slice and decode
// -----------------------------------------------------------------------------
// The window holds vectors v-2, v-1 and v, so every tap of an output in
// vector v-1 finds its sample for any cursor.
int dm_float_step(dm_float_t *f, const double *x, double *y, int *level, int *bits) {
  int lanes = f->lanes;
  memmove(f->window, f->window + lanes, 2 * (size_t)lanes * sizeof(double));
  memcpy(f->window + 2 * lanes, x, (size_t)lanes * sizeof(double));
  f->vectors++;
  if (f->vectors < 2) return 0;

  double threshold = 2.0 * f->level_scale;
  for (int q = 0; q < lanes; q++) {
    const double *centre = f->window + lanes + q + f->cursor;
    double sum = 0.0;
    for (int k = 0; k < DM_CHAN_TAPS; k++) sum += f->coef[k] * centre[-k];

    int decided;
    if (sum < -threshold)
      decided = 0;
    else if (sum < 0.0)
      decided = 1;
    else if (sum < threshold)
      decided = 2;
    else
      decided = 3;

    int gray = decided;
    if (f->precoder) gray = (decided + f->previous_level) & 3;
    f->previous_level = decided;

    if (y) y[q] = sum;
    if (level) level[q] = decided;
    if (bits) bits[q] = dm_chan_gray_decode(gray);
  }
  return 1;
}

// -----------------------------------------------------------------------------
// BER runs
// -----------------------------------------------------------------------------
#define BER_LANES   224
#define BER_WARMUP  4

static int popcount2(int v) { return (v & 1) + ((v >> 1) & 1); }

double dm_float_ber(int profile, uint32_t seed, double snr_db, int cursor, int precoder,
                    int64_t symbols) {
  dm_chan_t *c = dm_chan_create(profile, seed, BER_LANES);
  dm_float_t *f = dm_float_create(BER_LANES);
  if (!c || !f || cursor < 0 || cursor >= DM_CHAN_TAPS || symbols <= 0) {
    dm_chan_free(c);
    dm_float_free(f);
    return -1.0;
  }
  dm_chan_set_snr_db(c, snr_db);
  dm_chan_set_precoder(c, precoder);
  dm_float_set_precoder(f, precoder);

  double coef[DM_CHAN_TAPS];
  double scale;
  if (dm_chan_design_ffe_real(c, cursor, coef, &scale)) {
    dm_chan_free(c);
    dm_float_free(f);
    return -1.0;
  }
  dm_float_set_ffe(f, cursor, coef, scale);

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
