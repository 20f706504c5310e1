// =============================================================================
// mlse_scale.c : branch-metric clip and SHIFT on the target scales
// =============================================================================
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dm_chan.h"
#include "dm_float.h"

#define CURSOR      8
#define LANES       224
#define TAPS        DM_CHAN_TAPS
#define ENTRIES     16
#define STATES      4
#define SYMBOLS     4000000
#define WARMUP      4
#define TRACEBACK   64
#define DIFF_MAX    127
#define BM_MAX      2047
#define Y_MAX       511
#define Y_MIN       (-512)
#define POINTS_FILE "dv/tests/cases/snr_points.txt"

// Branch metric variants: the lane's clip and cap at each SHIFT, and the
// plain squared error on the same integer y and table
typedef struct {
  const char *name;
  int         shift;
  int         clip;
} variant_t;

static const variant_t variants[] = {
  {"unclipped", 0, 0},
  {"SHIFT 1",   1, 1},
  {"SHIFT 2",   2, 1},
  {"SHIFT 3",   3, 1},
  {"SHIFT 4",   4, 1},
};
#define VARIANTS ((int)(sizeof(variants) / sizeof(variants[0])))

// -----------------------------------------------------------------------------
// Full-length Viterbi on integer metrics
// -----------------------------------------------------------------------------
typedef struct {
  const variant_t *variant;
  int64_t          metric[STATES];
  uint8_t          survivor[TRACEBACK][STATES];
  int64_t          steps;
  int64_t          errors;
  int64_t          counted;
} viterbi_t;

static int64_t branch(const variant_t *v, int y, int level) {
  int64_t diff = abs(y - level);
  if (!v->clip) return diff * diff;
  if (diff > DIFF_MAX) diff = DIFF_MAX;
  int64_t bm = (diff * diff) >> v->shift;
  return bm > BM_MAX ? BM_MAX : bm;
}

// Returns the decided symbol TRACEBACK - 1 steps back, or -1 before then
static int viterbi_step(viterbi_t *v, int y, const int *table) {
  int64_t next[STATES];
  uint8_t *decision = v->survivor[v->steps % TRACEBACK];
  for (int a = 0; a < STATES; a++) {
    int64_t best   = INT64_MAX;
    int     winner = 0;
    for (int from = 0; from < STATES; from++) {
      int64_t candidate = v->metric[from] + branch(v->variant, y, table[4 * a + from]);
      if (candidate < best) {
        best   = candidate;
        winner = from;
      }
    }
    next[a]     = best;
    decision[a] = (uint8_t)winner;
  }
  int64_t lowest = next[0];
  int     state  = 0;
  for (int a = 1; a < STATES; a++) {
    if (next[a] < lowest) {
      lowest = next[a];
      state  = a;
    }
  }
  for (int a = 0; a < STATES; a++) v->metric[a] = next[a] - lowest;
  v->steps++;
  if (v->steps < TRACEBACK) return -1;

  for (int64_t s = v->steps - 1; s > v->steps - TRACEBACK; s--) state = v->survivor[s % TRACEBACK][state];
  return state;
}

// -----------------------------------------------------------------------------
// One profile
// -----------------------------------------------------------------------------
static int read_point(int profile, double *snr_db, double *alpha) {
  FILE *file = fopen(POINTS_FILE, "r");
  char  line[256];
  int   found = 0;
  if (!file) return -1;
  while (fgets(line, sizeof(line), file)) {
    int  number;
    char name[64];
    if (line[0] == '#') continue;
    if (sscanf(line, "%d %63s %lf %lf", &number, name, snr_db, alpha) == 4 && number == profile) {
      found = 1;
      break;
    }
  }
  fclose(file);
  return found ? 0 : -1;
}

static int run_profile(int profile) {
  double snr_db;
  double alpha;
  if (read_point(profile, &snr_db, &alpha)) {
    fprintf(stderr, "mlse_scale: no point for profile %d in %s\n", profile, POINTS_FILE);
    return -1;
  }

  dm_chan_t *c = dm_chan_create(profile, 0, LANES);
  int        coef[TAPS];
  int        scale;
  double     design[ENTRIES];
  int        table[ENTRIES];
  if (!c) return -1;
  dm_chan_set_snr_db(c, snr_db);
  if (dm_chan_design_target(c, CURSOR, alpha, coef, &scale, design)) {
    dm_chan_free(c);
    return -1;
  }

  // Table as the lane rounds its 1/64 LSB entries
  int peak = 0;
  for (int i = 0; i < ENTRIES; i++) {
    int entry = (int)floor(64.0 * design[i] + 0.5);
    table[i]  = (entry + 32) >> 6;
    if (abs(table[i]) > peak) peak = abs(table[i]);
  }
  int step = 0;
  for (int b = 0; b < 4; b++)
    for (int a = 0; a < 3; a++)
      if (abs(table[4 * (a + 1) + b] - table[4 * a + b]) > step)
        step = abs(table[4 * (a + 1) + b] - table[4 * a + b]);

  viterbi_t viterbi[VARIANTS];
  memset(viterbi, 0, sizeof(viterbi));
  for (int i = 0; i < VARIANTS; i++) viterbi[i].variant = &variants[i];

  // FFE window of three vectors, as the lane sees its ADC codes
  int8_t  samples[LANES];
  int     window[3 * LANES];
  int64_t y_saturated   = 0;
  int64_t right_clipped = 0;
  int64_t branches      = 0;
  int64_t vectors     = SYMBOLS / LANES + WARMUP + 2;
  memset(window, 0, sizeof(window));
  for (int64_t v = 0; v < vectors; v++) {
    dm_chan_step(c, 0, NULL, samples);
    memmove(window, window + LANES, 2 * LANES * sizeof(int));
    for (int p = 0; p < LANES; p++) window[2 * LANES + p] = samples[p];
    if (v < 2) continue;

    for (int q = 0; q < LANES; q++) {
      const int *centre = window + LANES + q + CURSOR;
      int64_t    sum    = 0;
      for (int k = 0; k < TAPS; k++) sum += (int64_t)coef[k] * centre[-k];
      int64_t y = (sum + 32) >> 6;
      if (y > Y_MAX || y < Y_MIN) y_saturated++;
      if (y > Y_MAX) y = Y_MAX;
      if (y < Y_MIN) y = Y_MIN;

      int64_t n = (v - 1) * LANES + q;
      if (n > 0) {
        int right = 4 * dm_chan_tx_symbol(c, n) + dm_chan_tx_symbol(c, n - 1);
        if (abs((int)y - table[right]) > DIFF_MAX) right_clipped++;
        branches++;
      }
      for (int i = 0; i < VARIANTS; i++) {
        viterbi_t *vt = &viterbi[i];
        int detected = viterbi_step(vt, (int)y, table);
        int64_t m    = n - (TRACEBACK - 1);
        if (detected < 0 || m < WARMUP * LANES) continue;
        int sent = dm_chan_tx_symbol(c, m);
        if (sent < 0) continue;
        int differ = dm_chan_gray_decode(detected) ^ dm_chan_gray_decode(sent);
        vt->errors += (differ & 1) + (differ >> 1);
        vt->counted += 2;
      }
    }
  }

  double float_ber = dm_float_mlse_ber(profile, 0, snr_db, CURSOR, alpha, 0, 0, SYMBOLS);
  printf("%-8s SNR %.2f dB  alpha %.4f  L %d  largest level step %d  table peak %d\n",
         dm_chan_profile_name(profile), snr_db, alpha, scale, step, peak);
  printf("%-8s y saturated %.2e, |y - T| of the sent pair above 127 %.2e\n",
         dm_chan_profile_name(profile), (double)y_saturated / (double)branches,
         (double)right_clipped / (double)branches);
  printf("%-8s double-precision MLSE      BER %.3e\n", dm_chan_profile_name(profile), float_ber);
  for (int i = 0; i < VARIANTS; i++) {
    viterbi_t *vt = &viterbi[i];
    printf("%-8s integer %-16s  BER %.3e\n", dm_chan_profile_name(profile), vt->variant->name,
           (double)vt->errors / (double)vt->counted);
  }
  dm_chan_free(c);
  return 0;
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(void) {
  int failed = 0;
  for (int profile = 0; profile < 3; profile++) failed |= run_profile(profile) != 0;
  return failed;
}
