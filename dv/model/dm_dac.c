// =============================================================================
// dm_dac.c : static DAC model with compression and INL
// =============================================================================
#include "dm_dac.h"

#include <math.h>
#include <stdint.h>
#include <string.h>

#define FIT_PASSES  64

// -----------------------------------------------------------------------------
// Seeded Gaussian draws
// -----------------------------------------------------------------------------
static uint64_t split_mix(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static double uniform_open(uint64_t *state) { return ((double)(split_mix(state) >> 11) + 0.5) / 9007199254740992.0; }

static double gaussian(uint64_t *state) {
  double u = uniform_open(state);
  double v = uniform_open(state);
  return sqrt(-2.0 * log(u)) * cos(2.0 * M_PI * v);
}

// -----------------------------------------------------------------------------
// Transfer
// -----------------------------------------------------------------------------
void dm_dac_init(dm_dac_t *dac, double compression, double bow, double random_lsb, unsigned seed) {
  uint64_t state = ((uint64_t)seed << 32) ^ 0x6a09e667f3bcc909ull;
  dac->compression = compression;
  dac->bow         = bow;
  dac->random_lsb  = random_lsb;
  dac->seed        = seed;
  for (int i = 0; i < DM_DAC_CODES; i++) dac->err[i] = random_lsb * gaussian(&state);
}

void dm_dac_ideal(dm_dac_t *dac) {
  memset(dac, 0, sizeof(*dac));
}

static int clip_code(int code) { return code < -128 ? -128 : code > 127 ? 127 : code; }

// The bow is quadratic with its peak at code 0, measured against the line
// through the end codes. Its offset is taken out, so code 0 gives exactly 0.
double dm_dac_out_static(const dm_dac_t *dac, int code) {
  double x = clip_code(code) / 128.0;
  return clip_code(code) * (1.0 - dac->compression * x * x) - dac->bow * x * x;
}

double dm_dac_out(const dm_dac_t *dac, int code) {
  return dm_dac_out_static(dac, code) + dac->err[clip_code(code) + 128];
}

// -----------------------------------------------------------------------------
// Ratio level mismatch
// -----------------------------------------------------------------------------
double dm_dac_rlm(const double level[4]) {
  double mid   = 0.5 * (level[0] + level[3]);
  double lower = (level[1] - mid) / (level[0] - mid);
  double upper = (level[2] - mid) / (level[3] - mid);
  double rlm   = 3.0 * lower;
  if (3.0 * upper < rlm) rlm = 3.0 * upper;
  if (2.0 - 3.0 * lower < rlm) rlm = 2.0 - 3.0 * lower;
  if (2.0 - 3.0 * upper < rlm) rlm = 2.0 - 3.0 * upper;
  return rlm;
}

// -----------------------------------------------------------------------------
// Predistortion fit
// -----------------------------------------------------------------------------
static int table_code(const int *table, int y) {
  int index = (y + 512) >> 6;
  int frac  = (y + 512) & 63;
  int step  = (table[index + 1] - table[index]) * frac + 32;
  int code  = table[index] + (step >= 0 ? step >> 6 : -((-step + 63) >> 6));
  return clip_code(code);
}

// Squared error of segments first..last against y / 4, over reachable y only
static double fit_cost(const dm_dac_t *dac, const int *table, int first, int last) {
  double low  = dm_dac_out_static(dac, -128);
  double high = dm_dac_out_static(dac, 127);
  double cost = 0.0;
  if (first < 0) first = 0;
  if (last > DM_DAC_POINTS - 2) last = DM_DAC_POINTS - 2;
  for (int y = -512 + 64 * first; y < -448 + 64 * last; y++) {
    double target = y / 4.0;
    if (target < low || target > high) continue;
    double error = dm_dac_out_static(dac, table_code(table, y)) - target;
    cost += error * error;
  }
  return cost;
}

// Real code whose static output is target, extended linearly past the ends
static double inverse(const dm_dac_t *dac, double target) {
  double low  = dm_dac_out_static(dac, -128);
  double high = dm_dac_out_static(dac, 127);
  if (target <= low) return -128.0 + (target - low) / (dm_dac_out_static(dac, -127) - low);
  if (target >= high) return 127.0 + (target - high) / (high - dm_dac_out_static(dac, 126));
  int code = -128;
  while (dm_dac_out_static(dac, code + 1) < target) code++;
  double below = dm_dac_out_static(dac, code);
  double above = dm_dac_out_static(dac, code + 1);
  return code + (target - below) / (above - below);
}

void dm_dac_fit(const dm_dac_t *dac, int table[DM_DAC_POINTS]) {
  // Start from the inverse at every breakpoint
  for (int i = 0; i < DM_DAC_POINTS; i++) {
    double code = floor(inverse(dac, (-512 + 64 * i) / 4.0) + 0.5);
    table[i] = code > 255.0 ? 255 : code < -256.0 ? -256 : (int)code;
  }

  // Coordinate descent on the two segments each breakpoint bounds
  for (int pass = 0; pass < FIT_PASSES; pass++) {
    int moved = 0;
    for (int i = 0; i < DM_DAC_POINTS; i++) {
      for (int step = -1; step <= 1; step += 2) {
        int    old  = table[i];
        double cost = fit_cost(dac, table, i - 1, i);
        if (old + step > 255 || old + step < -256) continue;
        table[i] = old + step;
        if (fit_cost(dac, table, i - 1, i) < cost - 1e-12) moved = 1;
        else table[i] = old;
      }
    }
    if (!moved) break;
  }
}
