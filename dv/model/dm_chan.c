// =============================================================================
// dm_chan.c : channel, TI-ADC and phase-interpolator model
// =============================================================================
#include "dm_chan.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Profiles
// -----------------------------------------------------------------------------
#define PULSE_PRE     8
#define PULSE_POST    24
#define PULSE_SPAN    (PULSE_PRE + PULSE_POST + 1)
#define PULSE_GRID    1024
#define HISTORY_MASK  (DM_CHAN_HISTORY - 1)
#define LOS_SCALE     0.01
#define PI            3.14159265358979323846
#define SQRT2         1.41421356237309504880

typedef struct {
  const char *name;
  uint32_t    seed;
  double      bandwidth;    // Gaussian -3 dB bandwidth, fraction of baud rate
  double      pole_ui;      // one-pole time constant, UI
  double      level[4];     // transmitted levels before AC coupling
  double      rj_ui;        // random jitter, rms
  double      sj_ui;        // sinusoidal jitter, amplitude
  double      sj_freq;      // sinusoidal jitter, fraction of baud rate
  double      snr_db;       // default SNR
  double      snr_ber1e4;   // SNR for a slicer BER near 1e-4
  double      lsb_per_level;
} profile_t;

static const profile_t profiles[DM_CHAN_PROFILES] = {
  // name     seed         bw    pole  levels                     rj     sj     sj_freq snr    ber1e4 lsb
  {"short",   0x5a17c0deu, 0.45, 0.10, {-3.0, -0.96, 0.96, 2.88}, 0.010, 0.020, 1.0e-5, 26.0,  19.4,  36.0},
  {"long",    0x10e6c4a1u, 0.27, 0.50, {-3.0, -0.93, 0.93, 2.76}, 0.010, 0.020, 1.0e-5, 33.0,  27.2,  38.0},
  {"jittery", 0x717e7e11u, 0.38, 0.20, {-3.0, -0.90, 1.00, 2.82}, 0.025, 0.060, 2.0e-5, 28.0,  21.7,  36.0},
  {"ideal",   0x1dea1000u, 0.00, 0.00, {-3.0, -1.00, 1.00, 3.00}, 0.000, 0.000, 0.0,    200.0, 200.0, 32.0},
};

// -----------------------------------------------------------------------------
// Model state
// -----------------------------------------------------------------------------
struct dm_chan {
  int       profile;
  int       lanes;
  uint32_t  seed;
  profile_t params;

  double    level[4];
  double    level_power;
  double    snr_db;
  double    noise_rms;
  double    ppm;
  double    rj_ui;
  double    sj_ui;
  double    sj_freq;
  double    sj_phase;
  double    phase_offset;
  int       los;

  int       source;
  uint32_t  prbs;
  uint64_t  data_rng[4];
  int       precoder;
  int       precoder_state;
  int64_t   burst_start;
  int64_t   burst_length;
  int       burst_shift;

  uint8_t  *symbol;
  uint8_t  *bits;
  int64_t   generated;

  double    slice_offset[DM_CHAN_SLICES];
  double    slice_gain[DM_CHAN_SLICES];
  double    slice_skew[DM_CHAN_SLICES];
  int       slice_early[DM_CHAN_SLICES];
  int       slice_saturate[DM_CHAN_SLICES];

  int       started;
  int       previous_code;
  int64_t   phase_codes;
  int64_t   vectors;

  uint64_t  noise_rng[4];
  int       gauss_valid;
  double    gauss_spare;

  int       ideal;
  double   *pulse;
  double   *analog;
  int       reference_on;
  double   *reference;

  int       external;
  double    external_mean;
  double   *external_level;
  int64_t   starved;

  int       filter_taps;
  int       filter_cursor;
  double    filter[DM_CHAN_FILTER_TAPS];
};

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
static uint64_t splitmix64(uint64_t *x) {
  uint64_t z = (*x += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static void rng_seed(uint64_t *s, uint64_t seed) {
  for (int i = 0; i < 4; i++) s[i] = splitmix64(&seed);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

// xoshiro256**
static uint64_t rng_next(uint64_t *s) {
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t      = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

static double rng_uniform(uint64_t *s) {
  return ((double)(rng_next(s) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

// Box-Muller, second value of each pair kept
static double gauss(dm_chan_t *c) {
  if (c->gauss_valid) {
    c->gauss_valid = 0;
    return c->gauss_spare;
  }
  double u1     = rng_uniform(c->noise_rng);
  double u2     = rng_uniform(c->noise_rng);
  double radius = sqrt(-2.0 * log(u1));
  c->gauss_spare = radius * sin(2.0 * PI * u2);
  c->gauss_valid = 1;
  return radius * cos(2.0 * PI * u2);
}

// -----------------------------------------------------------------------------
// Pulse response
// -----------------------------------------------------------------------------
static double normal_cdf(double x) { return 0.5 * erfc(-x / SQRT2); }

// Step response of a Gaussian low-pass followed by one real pole. The pole
// term is formed in the log domain because exp() alone overflows before the
// CDF underflows for early times.
static double step_response(double t, double sigma, double tau) {
  if (tau <= 0.0) return normal_cdf(t / sigma);
  double cdf = normal_cdf(t / sigma);
  double b   = t / sigma - sigma / tau;
  double tail_cdf = normal_cdf(b);
  if (tail_cdf <= 0.0) return cdf;
  double a = -t / tau + sigma * sigma / (2.0 * tau * tau);
  return cdf - exp(a + log(tail_cdf));
}

static double pulse_raw(double t, double sigma, double tau) {
  return step_response(t + 0.5, sigma, tau) - step_response(t - 0.5, sigma, tau);
}

static double profile_sigma(const profile_t *p) {
  return sqrt(log(2.0)) / (2.0 * PI * p->bandwidth);
}

// Shift that puts the pulse peak at t = 0
static double pulse_peak(double sigma, double tau) {
  double best_t = 0.0;
  double best   = -1.0;
  for (int i = -2048; i <= 4096; i++) {
    double t = i / 1024.0;
    double h = pulse_raw(t, sigma, tau);
    if (h > best) {
      best   = h;
      best_t = t;
    }
  }
  return best_t;
}

// Table layout: pulse[fraction * PULSE_SPAN + j] = h(j - PULSE_PRE + fraction)
static void build_pulse(dm_chan_t *c) {
  double sigma = profile_sigma(&c->params);
  double tau   = c->params.pole_ui;
  double peak  = pulse_peak(sigma, tau);
  for (int f = 0; f <= PULSE_GRID; f++) {
    for (int j = 0; j < PULSE_SPAN; j++) {
      double t = (double)(j - PULSE_PRE) + (double)f / PULSE_GRID;
      c->pulse[f * PULSE_SPAN + j] = pulse_raw(t + peak, sigma, tau);
    }
  }
}

// Exact pulse at integer lags, used by the FFE design. A transmit filter set
// with dm_chan_set_design_filter is folded in here and nowhere else.
static void sampled_pulse(const dm_chan_t *c, double *h) {
  double raw[PULSE_SPAN];

  if (c->ideal) {
    for (int j = 0; j < PULSE_SPAN; j++) raw[j] = (j == PULSE_PRE) ? 1.0 : 0.0;
  } else {
    double sigma = profile_sigma(&c->params);
    double tau   = c->params.pole_ui;
    double peak  = pulse_peak(sigma, tau);
    for (int j = 0; j < PULSE_SPAN; j++) raw[j] = pulse_raw(j - PULSE_PRE + peak, sigma, tau);
  }

  if (c->filter_taps == 0) {
    for (int j = 0; j < PULSE_SPAN; j++) h[j] = raw[j];
    return;
  }
  for (int j = 0; j < PULSE_SPAN; j++) {
    h[j] = 0.0;
    for (int k = 0; k < c->filter_taps; k++) {
      int i = j + c->filter_cursor - k;
      if (i >= 0 && i < PULSE_SPAN) h[j] += c->filter[k] * raw[i];
    }
  }
}

// -----------------------------------------------------------------------------
// Transmitter
// -----------------------------------------------------------------------------
int dm_chan_gray_encode(int bits) {
  static const int map[4] = {0, 1, 3, 2};
  return map[bits & 3];
}

int dm_chan_gray_decode(int level) {
  static const int map[4] = {0, 1, 3, 2};
  return map[level & 3];
}

static int source_bit(dm_chan_t *c) {
  if (c->source == DM_CHAN_SRC_RANDOM) return (int)(rng_next(c->data_rng) >> 63);
  int bit         = (int)(c->prbs & 1u);
  uint32_t newbit = (c->prbs ^ (c->prbs >> 3)) & 1u;
  c->prbs         = (c->prbs >> 1) | (newbit << 30);
  return bit;
}

static void generate_to(dm_chan_t *c, int64_t last) {
  if (c->external) {
    if (last >= c->generated) c->starved++;
    return;
  }
  while (c->generated <= last) {
    int lsb   = source_bit(c);
    int msb   = source_bit(c);
    int bits  = (msb << 1) | lsb;
    int gray  = dm_chan_gray_encode(bits);
    int level = gray;
    if (c->precoder) level = (gray - c->precoder_state) & 3;
    c->precoder_state = level;

    int64_t slot      = c->generated & HISTORY_MASK;
    c->symbol[slot]   = (uint8_t)level;
    c->bits[slot]     = (uint8_t)bits;
    c->generated++;
  }
}

static int sent_level(const dm_chan_t *c, int64_t n) {
  int level = c->symbol[n & HISTORY_MASK];
  if (n >= c->burst_start && n < c->burst_start + c->burst_length) level = (level + c->burst_shift) & 3;
  return level;
}

static int in_history(const dm_chan_t *c, int64_t n) {
  return n >= 0 && n < c->generated && n >= c->generated - DM_CHAN_HISTORY;
}

static double symbol_level(const dm_chan_t *c, int64_t n) {
  return c->external ? c->external_level[n & HISTORY_MASK] : c->level[sent_level(c, n)];
}

int dm_chan_tx_symbol(const dm_chan_t *c, int64_t n) {
  if (!c || !in_history(c, n)) return -1;
  return sent_level(c, n);
}

int dm_chan_tx_bits(const dm_chan_t *c, int64_t n) {
  if (!c || !in_history(c, n)) return -1;
  return c->bits[n & HISTORY_MASK];
}

int64_t dm_chan_tx_generated(const dm_chan_t *c) { return c ? c->generated : 0; }

// -----------------------------------------------------------------------------
// Life cycle
// -----------------------------------------------------------------------------
static void update_noise(dm_chan_t *c) {
  c->noise_rms = sqrt(c->level_power / pow(10.0, c->snr_db / 10.0));
}

static void prbs_seed(dm_chan_t *c, uint32_t seed) {
  uint64_t x = seed;
  uint32_t state = (uint32_t)splitmix64(&x) & 0x7fffffffu;
  c->prbs = state ? state : 0x7fffffffu;
}

dm_chan_t *dm_chan_create(int profile, uint32_t seed, int lanes) {
  if (profile < 0 || profile >= DM_CHAN_PROFILES) return NULL;
  if (lanes < DM_CHAN_SLICES || lanes > 224 || lanes % DM_CHAN_SLICES) return NULL;

  dm_chan_t *c = (dm_chan_t *)calloc(1, sizeof(*c));
  if (!c) return NULL;
  c->profile = profile;
  c->lanes   = lanes;
  c->params    = profiles[profile];
  c->seed    = seed ? seed : c->params.seed;
  c->ideal   = c->params.bandwidth <= 0.0;

  c->symbol = (uint8_t *)calloc(DM_CHAN_HISTORY, 1);
  c->bits   = (uint8_t *)calloc(DM_CHAN_HISTORY, 1);
  c->analog = (double *)calloc((size_t)lanes, sizeof(double));
  c->pulse  = c->ideal ? NULL : (double *)malloc(sizeof(double) * (PULSE_GRID + 1) * PULSE_SPAN);
  if (!c->symbol || !c->bits || !c->analog || (!c->ideal && !c->pulse)) {
    dm_chan_free(c);
    return NULL;
  }
  if (!c->ideal) build_pulse(c);

  // AC coupling removes the mean of the equiprobable levels
  double mean = 0.25 * (c->params.level[0] + c->params.level[1] + c->params.level[2] + c->params.level[3]);
  c->level_power = 0.0;
  for (int i = 0; i < 4; i++) {
    c->level[i] = c->params.level[i] - mean;
    c->level_power += 0.25 * c->level[i] * c->level[i];
  }

  c->snr_db  = c->params.snr_db;
  c->rj_ui   = c->params.rj_ui;
  c->sj_ui   = c->params.sj_ui;
  c->sj_freq = c->params.sj_freq;
  update_noise(c);

  uint64_t x = ((uint64_t)c->seed << 16) ^ 0x6a09e667f3bcc908ull;
  rng_seed(c->noise_rng, splitmix64(&x));
  rng_seed(c->data_rng, splitmix64(&x));
  c->sj_phase = 2.0 * PI * rng_uniform(c->noise_rng);
  prbs_seed(c, c->seed);

  c->burst_shift = 2;
  for (int s = 0; s < DM_CHAN_SLICES; s++) c->slice_gain[s] = 1.0;
  return c;
}

void dm_chan_free(dm_chan_t *c) {
  if (!c) return;
  free(c->symbol);
  free(c->bits);
  free(c->analog);
  free(c->reference);
  free(c->external_level);
  free(c->pulse);
  free(c);
}

const char *dm_chan_profile_name(int profile) {
  if (profile < 0 || profile >= DM_CHAN_PROFILES) return "";
  return profiles[profile].name;
}

int dm_chan_lanes(const dm_chan_t *c) { return c ? c->lanes : 0; }

double dm_chan_profile_snr_db(int profile) {
  return (profile < 0 || profile >= DM_CHAN_PROFILES) ? 0.0 : profiles[profile].snr_db;
}

double dm_chan_profile_snr_ber1e4(int profile) {
  return (profile < 0 || profile >= DM_CHAN_PROFILES) ? 0.0 : profiles[profile].snr_ber1e4;
}

double dm_chan_profile_lsb_per_level(int profile) {
  return (profile < 0 || profile >= DM_CHAN_PROFILES) ? 0.0 : profiles[profile].lsb_per_level;
}

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
void dm_chan_set_snr_db(dm_chan_t *c, double snr_db) {
  c->snr_db = snr_db;
  update_noise(c);
}

double dm_chan_get_snr_db(const dm_chan_t *c) { return c->snr_db; }
void dm_chan_set_ppm(dm_chan_t *c, double ppm) { c->ppm = ppm; }
void dm_chan_set_rj(dm_chan_t *c, double rms_ui) { c->rj_ui = rms_ui; }

void dm_chan_set_sj(dm_chan_t *c, double amplitude_ui, double freq_baud) {
  c->sj_ui   = amplitude_ui;
  c->sj_freq = freq_baud;
}

void dm_chan_set_phase_offset(dm_chan_t *c, double ui) { c->phase_offset = ui; }
void dm_chan_set_los(dm_chan_t *c, int on) { c->los = on != 0; }

void dm_chan_set_source(dm_chan_t *c, int source, uint32_t seed) {
  c->source = (source == DM_CHAN_SRC_RANDOM) ? DM_CHAN_SRC_RANDOM : DM_CHAN_SRC_PRBS31;
  if (c->source == DM_CHAN_SRC_RANDOM) {
    uint64_t x = ((uint64_t)seed << 20) ^ 0xbb67ae8584caa73bull;
    rng_seed(c->data_rng, splitmix64(&x));
  } else {
    prbs_seed(c, seed);
  }
}

void dm_chan_set_precoder(dm_chan_t *c, int on) { c->precoder = on != 0; }

void dm_chan_set_burst(dm_chan_t *c, int64_t start, int length) {
  c->burst_start  = start;
  c->burst_length = length > 0 ? length : 0;
}

void dm_chan_set_burst_shift(dm_chan_t *c, int shift) {
  if (shift >= 1 && shift <= 3) c->burst_shift = shift;
}

static int slice_ok(int slice) { return slice >= 0 && slice < DM_CHAN_SLICES; }

void dm_chan_set_slice_offset(dm_chan_t *c, int slice, double lsb) {
  if (slice_ok(slice)) c->slice_offset[slice] = lsb;
}

void dm_chan_set_slice_gain(dm_chan_t *c, int slice, double gain) {
  if (slice_ok(slice)) c->slice_gain[slice] = gain;
}

void dm_chan_set_slice_skew(dm_chan_t *c, int slice, double ui) {
  if (slice_ok(slice)) c->slice_skew[slice] = ui;
}

void dm_chan_set_slice_latency(dm_chan_t *c, int slice, int early) {
  if (slice_ok(slice)) c->slice_early[slice] = early != 0;
}

void dm_chan_set_slice_saturate(dm_chan_t *c, int slice, int mode) {
  if (slice_ok(slice)) c->slice_saturate[slice] = mode;
}

// A generator of its own, so the draw leaves the noise and data streams as
// they were
void dm_chan_draw_mismatch(dm_chan_t *c, uint32_t seed, double offset_lsb, double gain_spread,
                           double skew_ui) {
  uint64_t state[4];
  uint64_t x = ((uint64_t)seed << 24) ^ 0x3c6ef372fe94f82bull;
  rng_seed(state, splitmix64(&x));
  for (int s = 0; s < DM_CHAN_SLICES; s++) {
    c->slice_offset[s] = offset_lsb * (2.0 * rng_uniform(state) - 1.0);
    c->slice_gain[s]   = 1.0 + gain_spread * (2.0 * rng_uniform(state) - 1.0);
    c->slice_skew[s]   = skew_ui * (2.0 * rng_uniform(state) - 1.0);
  }
}

double dm_chan_slice_offset(const dm_chan_t *c, int slice) {
  return slice_ok(slice) ? c->slice_offset[slice] : 0.0;
}

double dm_chan_slice_gain(const dm_chan_t *c, int slice) {
  return slice_ok(slice) ? c->slice_gain[slice] : 1.0;
}

double dm_chan_slice_skew(const dm_chan_t *c, int slice) {
  return slice_ok(slice) ? c->slice_skew[slice] : 0.0;
}

int dm_chan_set_reference(dm_chan_t *c, int on) {
  if (on && !c->reference) {
    c->reference = (double *)calloc((size_t)c->lanes, sizeof(double));
    if (!c->reference) return -1;
  }
  c->reference_on = on != 0;
  return 0;
}

// -----------------------------------------------------------------------------
// External transmitter
// -----------------------------------------------------------------------------
int dm_chan_set_external(dm_chan_t *c, const double *level) {
  if (c->generated > 0 || c->started) return -1;
  if (!c->external_level) {
    c->external_level = (double *)calloc(DM_CHAN_HISTORY, sizeof(double));
    if (!c->external_level) return -1;
  }
  c->external_mean = 0.25 * (level[0] + level[1] + level[2] + level[3]);
  c->level_power   = 0.0;
  for (int i = 0; i < 4; i++) {
    c->level[i] = level[i] - c->external_mean;
    c->level_power += 0.25 * c->level[i] * c->level[i];
  }
  c->external = 1;
  update_noise(c);
  return 0;
}

void dm_chan_push_level(dm_chan_t *c, double level, int symbol, int bits) {
  int64_t slot = c->generated & HISTORY_MASK;
  c->external_level[slot] = level - c->external_mean;
  c->symbol[slot]         = (uint8_t)(symbol & 3);
  c->bits[slot]           = (uint8_t)(bits & 3);
  c->generated++;
}

int64_t dm_chan_external_starved(const dm_chan_t *c) { return c->starved; }

int dm_chan_set_design_filter(dm_chan_t *c, const double *taps, int count, int cursor) {
  if (!c || count < 0 || count > DM_CHAN_FILTER_TAPS || (count > 0 && (cursor < 0 || cursor >= count)))
    return -1;
  c->filter_taps   = count;
  c->filter_cursor = cursor;
  for (int k = 0; k < count; k++) c->filter[k] = taps[k];
  return 0;
}

// -----------------------------------------------------------------------------
// Sampling
// -----------------------------------------------------------------------------
// Received signal in level units for sample n taken at time n + offset
static double received(dm_chan_t *c, int64_t n, double offset) {
  double  whole    = floor(offset);
  int64_t centre   = n + (int64_t)whole;
  double  fraction = offset - whole;

  if (c->ideal) {
    int64_t k = centre + (fraction >= 0.5 ? 1 : 0);
    generate_to(c, k);
    return in_history(c, k) ? symbol_level(c, k) : 0.0;
  }

  generate_to(c, centre + PULSE_PRE + 1);
  double        position = fraction * PULSE_GRID;
  int           bin      = (int)position;
  double        weight   = position - bin;
  const double *lower    = c->pulse + (size_t)bin * PULSE_SPAN;
  const double *upper    = lower + PULSE_SPAN;

  // h(j - PULSE_PRE + fraction) weights symbol centre - (j - PULSE_PRE)
  double sum = 0.0;
  for (int j = 0; j < PULSE_SPAN; j++) {
    int64_t k = centre - (j - PULSE_PRE);
    if (!in_history(c, k)) continue;
    double h = lower[j] + weight * (upper[j] - lower[j]);
    sum += h * symbol_level(c, k);
  }
  return sum;
}

void dm_chan_step(dm_chan_t *c, int pi_code, const int *skew_trim, int8_t *samples) {
  int code = pi_code & (DM_CHAN_PI_STEPS - 1);
  if (!c->started) {
    c->phase_codes = code;
    c->started     = 1;
  } else {
    int delta = (code - c->previous_code) & (DM_CHAN_PI_STEPS - 1);
    if (delta >= DM_CHAN_PI_STEPS / 2) delta -= DM_CHAN_PI_STEPS;
    c->phase_codes += delta;
  }
  c->previous_code = code;

  double phase = (double)c->phase_codes / DM_CHAN_PI_STEPS + c->phase_offset;
  double scale = c->params.lsb_per_level;

  for (int p = 0; p < c->lanes; p++) {
    int     s      = p % DM_CHAN_SLICES;
    int64_t vector = c->vectors + (c->slice_early[s] ? 1 : 0);
    int64_t n      = vector * c->lanes + p;

    // sampling instant
    double trim   = skew_trim ? (double)skew_trim[s] / DM_CHAN_TRIM_STEPS : 0.0;
    double offset = (double)n * c->ppm * 1e-6 + phase + c->slice_skew[s] + trim;
    if (c->sj_ui != 0.0) offset += c->sj_ui * sin(2.0 * PI * c->sj_freq * (double)n + c->sj_phase);
    if (c->rj_ui != 0.0) offset += c->rj_ui * gauss(c);

    // analog front end
    double x = received(c, n, offset);
    double noise = c->noise_rms > 0.0 ? c->noise_rms * gauss(c) : 0.0;
    if (c->los) x *= LOS_SCALE;
    x += noise;

    // same noise and jitter at the nominal instant, no slice error
    if (c->reference_on) {
      double nominal = received(c, n, offset - c->slice_skew[s] - trim);
      if (c->los) nominal *= LOS_SCALE;
      c->reference[p] = (nominal + noise) * scale;
    }

    // slice gain, offset and quantizer
    double analog = x * scale * c->slice_gain[s] + c->slice_offset[s];
    switch (c->slice_saturate[s]) {
      case DM_CHAN_SAT_HIGH: analog = 127.0; break;
      case DM_CHAN_SAT_LOW:  analog = -128.0; break;
      case DM_CHAN_SAT_CLIP: analog *= 8.0; break;
      default: break;
    }
    c->analog[p] = analog;

    double code_value = floor(analog + 0.5);
    if (code_value > 127.0) code_value = 127.0;
    if (code_value < -128.0) code_value = -128.0;
    samples[p] = (int8_t)code_value;
  }
  c->vectors++;
}

void dm_chan_last_analog(const dm_chan_t *c, double *analog) {
  memcpy(analog, c->analog, sizeof(double) * (size_t)c->lanes);
}

int dm_chan_last_reference(const dm_chan_t *c, double *analog) {
  if (!c->reference_on) return -1;
  memcpy(analog, c->reference, sizeof(double) * (size_t)c->lanes);
  return 0;
}

int64_t dm_chan_vector_count(const dm_chan_t *c) { return c->vectors; }
int64_t dm_chan_phase_codes(const dm_chan_t *c) { return c->phase_codes; }
double dm_chan_phase_ui(const dm_chan_t *c) { return (double)c->phase_codes / DM_CHAN_PI_STEPS; }

int64_t dm_chan_symbol_offset(const dm_chan_t *c) {
  double n      = (double)c->vectors * c->lanes;
  double offset = n * c->ppm * 1e-6 + dm_chan_phase_ui(c) + c->phase_offset;
  return (int64_t)floor(offset + 0.5);
}

// -----------------------------------------------------------------------------
// FFE design
// -----------------------------------------------------------------------------
// Cholesky solve of the SPD system a x = b, a overwritten
static int solve_spd(double *a, double *b, int size) {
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

// Linear part of the level mapping, least squares against -3, -1, +1, +3
static double level_gain(const dm_chan_t *c, double *residual_power) {
  static const double ideal[4] = {-3.0, -1.0, 1.0, 3.0};
  double gain = 0.0;
  for (int i = 0; i < 4; i++) gain += ideal[i] * c->level[i];
  gain /= 20.0;
  double power = 0.0;
  for (int i = 0; i < 4; i++) {
    double r = c->level[i] - gain * ideal[i];
    power += 0.25 * r * r;
  }
  *residual_power = power;
  return gain;
}

static double response_at(const double *h, int lag) {
  int j = lag + PULSE_PRE;
  return (j >= 0 && j < PULSE_SPAN) ? h[j] : 0.0;
}

static int design_partial(const dm_chan_t *c, int cursor, double alpha, double beta, double *coef,
                          double *target_scale) {
  double h[PULSE_SPAN];
  double residual;
  sampled_pulse(c, h);
  double gain = level_gain(c, &residual) * c->params.lsb_per_level;
  for (int j = 0; j < PULSE_SPAN; j++) h[j] *= gain;

  // Tap k reads x[n + lag(k)], lag(k) = cursor - k, and x[n + lag] holds
  // a[n - 1] with weight h(lag + 1)
  double symbol_power = 5.0;
  double noise = c->noise_rms * c->params.lsb_per_level;
  double noise_power = noise * noise + 1.0 / 12.0 + residual * c->params.lsb_per_level * c->params.lsb_per_level;
  double matrix[DM_CHAN_TAPS * DM_CHAN_TAPS];
  double vector[DM_CHAN_TAPS];
  for (int k = 0; k < DM_CHAN_TAPS; k++) {
    int lag_k = cursor - k;
    for (int l = 0; l < DM_CHAN_TAPS; l++) {
      int    lag_l = cursor - l;
      double sum   = 0.0;
      for (int j = -PULSE_PRE - DM_CHAN_TAPS; j <= PULSE_POST + DM_CHAN_TAPS; j++) {
        sum += response_at(h, lag_k - j) * response_at(h, lag_l - j);
      }
      matrix[k * DM_CHAN_TAPS + l] = symbol_power * sum + (k == l ? noise_power : 0.0);
    }
    double wanted = response_at(h, lag_k) + alpha * response_at(h, lag_k + 1);
    if (beta != 0.0) wanted += beta * response_at(h, lag_k + 2);
    vector[k] = symbol_power * wanted;
  }
  if (solve_spd(matrix, vector, DM_CHAN_TAPS)) return -1;

  // Normalise to a unit main tap and report the unbiased level scale
  double main = vector[cursor];
  if (main == 0.0) return -1;
  double scale = 0.0;
  for (int k = 0; k < DM_CHAN_TAPS; k++) {
    coef[k] = vector[k] / main;
    scale += coef[k] * response_at(h, cursor - k);
  }
  *target_scale = scale;
  return 0;
}

int dm_chan_design_target_real(const dm_chan_t *c, int cursor, double alpha, double *coef,
                               double *target_scale) {
  if (!c || cursor < 0 || cursor >= DM_CHAN_TAPS || alpha < 0.0 || alpha > 1.0) return -1;
  return design_partial(c, cursor, alpha, 0.0, coef, target_scale);
}

int dm_chan_design_target2_real(const dm_chan_t *c, int cursor, double alpha, double beta,
                                double *coef, double *target_scale) {
  if (!c || cursor < 0 || cursor >= DM_CHAN_TAPS || alpha < 0.0 || alpha > 1.0) return -1;
  if (beta < -1.0 || beta > 1.0) return -1;
  return design_partial(c, cursor, alpha, beta, coef, target_scale);
}

int dm_chan_design_ffe_real(const dm_chan_t *c, int cursor, double *coef, double *target_scale) {
  return dm_chan_design_target_real(c, cursor, 0.0, coef, target_scale);
}

int dm_chan_design_levels(const dm_chan_t *c, int cursor, const double *coef, double *table) {
  if (!c || cursor < 0 || cursor >= DM_CHAN_TAPS) return -1;

  // Combined response to the current and the previous symbol
  double h[PULSE_SPAN];
  double current  = 0.0;
  double previous = 0.0;
  sampled_pulse(c, h);
  for (int k = 0; k < DM_CHAN_TAPS; k++) {
    current += coef[k] * response_at(h, cursor - k);
    previous += coef[k] * response_at(h, cursor - k + 1);
  }
  current *= c->params.lsb_per_level;
  previous *= c->params.lsb_per_level;

  // Other symbols add nothing on average, since the coupled levels have zero mean
  for (int a = 0; a < 4; a++)
    for (int b = 0; b < 4; b++) table[4 * a + b] = current * c->level[a] + previous * c->level[b];
  return 0;
}

int dm_chan_design_levels64(const dm_chan_t *c, int cursor, const double *coef, double *table) {
  if (!c || cursor < 0 || cursor >= DM_CHAN_TAPS) return -1;

  // Response to the current symbol and the two before it
  double h[PULSE_SPAN];
  double weight[3] = {0.0, 0.0, 0.0};
  sampled_pulse(c, h);
  for (int k = 0; k < DM_CHAN_TAPS; k++)
    for (int d = 0; d < 3; d++) weight[d] += coef[k] * response_at(h, cursor - k + d);
  for (int d = 0; d < 3; d++) weight[d] *= c->params.lsb_per_level;

  for (int a = 0; a < 4; a++)
    for (int b = 0; b < 4; b++)
      for (int e = 0; e < 4; e++)
        table[16 * a + 4 * b + e] =
            weight[0] * c->level[a] + weight[1] * c->level[b] + weight[2] * c->level[e];
  return 0;
}

static double equalized_scale(const dm_chan_t *c, int cursor, const int *coef) {
  double h[PULSE_SPAN];
  double residual;
  sampled_pulse(c, h);
  double gain  = level_gain(c, &residual) * c->params.lsb_per_level;
  double scale = 0.0;
  for (int k = 0; k < DM_CHAN_TAPS; k++) scale += coef[k] * gain * response_at(h, cursor - k);
  return scale / 64.0;
}

static int quantize_taps(const double *real, double factor, int *coef) {
  int clipped = 0;
  for (int k = 0; k < DM_CHAN_TAPS; k++) {
    double v = floor(real[k] * factor + 0.5);
    if (v > 511.0) { v = 511.0; clipped = 1; }
    if (v < -512.0) { v = -512.0; clipped = 1; }
    coef[k] = (int)v;
  }
  return clipped;
}

int dm_chan_design_ffe(const dm_chan_t *c, int cursor, int *coef, int *target_scale) {
  double real[DM_CHAN_TAPS];
  double scale;
  if (dm_chan_design_ffe_real(c, cursor, real, &scale)) return -1;

  double largest = 0.0;
  for (int k = 0; k < DM_CHAN_TAPS; k++) largest = fmax(largest, fabs(real[k]));
  double factor = 256.0;
  if (largest * factor > 500.0) factor = 500.0 / largest;
  quantize_taps(real, factor, coef);
  *target_scale = (int)floor(equalized_scale(c, cursor, coef) + 0.5);
  return 0;
}

int dm_chan_design_ffe_scaled(const dm_chan_t *c, int cursor, double target_scale, int *coef) {
  double real[DM_CHAN_TAPS];
  double scale;
  if (target_scale <= 0.0 || dm_chan_design_ffe_real(c, cursor, real, &scale)) return -1;
  return quantize_taps(real, 64.0 * target_scale / scale, coef) ? 1 : 0;
}

// The scale is the largest that keeps the main tap at most 256, every tap at
// most 500, the table peak at most DESIGN_Y_PEAK and adjacent levels at most
// DESIGN_Y_STEP apart. The peak leaves room in the 10-bit y for the noise.
// The step limit is there because the lane clips |y - T| at 127 in its
// branch metric, which costs BER once adjacent levels are much more than 127
// apart (1.6 times the unclipped BER at a step of 229 on the short profile).
#define DESIGN_Y_PEAK  400.0
#define DESIGN_Y_STEP  144.0

static double largest_step(const double *table) {
  double step = 0.0;
  for (int b = 0; b < 4; b++)
    for (int a = 0; a < 3; a++) step = fmax(step, fabs(table[4 * (a + 1) + b] - table[4 * a + b]));
  return step;
}

int dm_chan_design_target(const dm_chan_t *c, int cursor, double alpha, int *coef,
                          int *target_scale, double *table) {
  double real[DM_CHAN_TAPS];
  double quantized[DM_CHAN_TAPS];
  double levels[16];
  double scale;
  if (dm_chan_design_target_real(c, cursor, alpha, real, &scale)) return -1;

  double largest = 0.0;
  for (int k = 0; k < DM_CHAN_TAPS; k++) largest = fmax(largest, fabs(real[k]));
  double factor = 256.0;
  if (largest * factor > 500.0) factor = 500.0 / largest;

  // Limits on y, with the taps scaled by factor / 64
  dm_chan_design_levels(c, cursor, real, levels);
  double peak = 0.0;
  for (int i = 0; i < 16; i++) peak = fmax(peak, fabs(levels[i]) * factor / 64.0);
  if (peak > DESIGN_Y_PEAK) factor *= DESIGN_Y_PEAK / peak;
  double step = largest_step(levels) * factor / 64.0;
  if (step > DESIGN_Y_STEP) factor *= DESIGN_Y_STEP / step;

  quantize_taps(real, factor, coef);
  for (int k = 0; k < DM_CHAN_TAPS; k++) quantized[k] = coef[k] / 64.0;
  *target_scale = (int)floor(equalized_scale(c, cursor, coef) + 0.5);
  if (table) dm_chan_design_levels(c, cursor, quantized, table);
  return 0;
}
