// =============================================================================
// gen_snr_points8.c : eight-state target and SNR per profile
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
#define TARGET_BER     1e-4
#define COARSE_STEP    0.125
#define FINE_STEP      0.0625
#define BETA_LOW       (-0.25)
#define BETA_HIGH      0.75
#define GRID_SYMBOLS   2000000
#define SYMBOLS        6000000
#define CAPTURE        2000000
#define RESOLUTION_DB  0.04
#define BRACKET_LOW    2.0
#define BRACKET_HIGH   1.0
#define START_OFFSET   0.3
#define PICKS          3
#define REGRESSORS     (TAPS + 3)

typedef struct {
  double snr4;
  double alpha4;
  double snr_db;
  double alpha;
  double beta;
  double ber;
  double ber_beta0;
  double beta_mse;
  double ber_mse;
  double ber_abs;
  double snr_abs;
} point_t;

static void fail(const char *message) {
  fprintf(stderr, "gen_snr_points8: %s\n", message);
  exit(1);
}

// -----------------------------------------------------------------------------
// Runs
// -----------------------------------------------------------------------------
// Every run uses the profile's own seed, so the grid compares receivers on
// the same noise.
static int profile;

static double run(double snr_db, double alpha, double beta, int form, long symbols) {
  double ber = dm_float_mlse8_ber(profile, 0, snr_db, CURSOR, alpha, beta, form, 0, symbols);
  if (ber < 0.0) fail("run failed");
  return ber;
}

// -----------------------------------------------------------------------------
// Target grid
// -----------------------------------------------------------------------------
// A coarse grid over alpha 0 to 1 and beta -0.25 to 0.75, then a fine grid
// around the coarse winner. The lowest BER wins, and a tie keeps the smaller
// alpha, then the smaller |beta|.
static void try_target(double snr_db, double alpha, double beta, double *best_ber,
                       double *best_alpha, double *best_beta) {
  if (alpha < 0.0 || alpha > 1.0 || beta < BETA_LOW || beta > BETA_HIGH) return;
  double ber = run(snr_db, alpha, beta, DM_FLOAT_METRIC_SQUARED, GRID_SYMBOLS);
  fprintf(stderr, "  %-8s %6.2f dB  alpha %.4f beta %+.4f  BER %.3e\n",
          dm_chan_profile_name(profile), snr_db, alpha, beta, ber);
  int better = ber < *best_ber;
  if (ber == *best_ber)
    better = alpha < *best_alpha || (alpha == *best_alpha && fabs(beta) < fabs(*best_beta));
  if (better) {
    *best_ber   = ber;
    *best_alpha = alpha;
    *best_beta  = beta;
  }
}

static void pick_target(double snr_db, double *alpha, double *beta) {
  double best_ber = 2.0, best_alpha = 0.0, best_beta = 0.0;
  for (double a = 0.0; a <= 1.0 + 1e-9; a += COARSE_STEP)
    for (double b = BETA_LOW; b <= BETA_HIGH + 1e-9; b += COARSE_STEP)
      try_target(snr_db, a, b, &best_ber, &best_alpha, &best_beta);

  double centre_alpha = best_alpha, centre_beta = best_beta;
  for (int i = -1; i <= 1; i++)
    for (int j = -1; j <= 1; j++)
      if (i || j)
        try_target(snr_db, centre_alpha + i * FINE_STEP, centre_beta + j * FINE_STEP, &best_ber,
                   &best_alpha, &best_beta);
  *alpha = best_alpha;
  *beta  = best_beta;
}

// -----------------------------------------------------------------------------
// Bisection
// -----------------------------------------------------------------------------
// The bracket widens until it holds the target, and the answer interpolates
// log BER between its ends.
static double find_snr(double start, double alpha, double beta, int form) {
  double low      = start - BRACKET_LOW;
  double high     = start + BRACKET_HIGH;
  double low_ber  = run(low, alpha, beta, form, SYMBOLS);
  double high_ber = run(high, alpha, beta, form, SYMBOLS);

  while (low_ber <= TARGET_BER) {
    low -= BRACKET_LOW;
    low_ber = run(low, alpha, beta, form, SYMBOLS);
  }
  while (high_ber > TARGET_BER) {
    high += BRACKET_HIGH;
    high_ber = run(high, alpha, beta, form, SYMBOLS);
  }

  while (high - low > RESOLUTION_DB) {
    double middle = 0.5 * (low + high);
    double ber    = run(middle, alpha, beta, form, SYMBOLS);
    fprintf(stderr, "  %-8s %6.2f dB  alpha %.4f beta %+.4f  form %d  BER %.3e\n",
            dm_chan_profile_name(profile), middle, alpha, beta, form, ber);
    if (ber > TARGET_BER) {
      low     = middle;
      low_ber = ber;
    } else {
      high     = middle;
      high_ber = ber;
    }
  }

  if (high_ber <= 0.0) return high;
  double fraction = (log(low_ber) - log(TARGET_BER)) / (log(low_ber) - log(high_ber));
  return low + fraction * (high - low);
}

// -----------------------------------------------------------------------------
// Minimum-MSE beta
// -----------------------------------------------------------------------------
// Least squares as the adaptation sees it. The main tap is 1, the first
// precursor keeps the value of the minimum-BER design, alpha is held at its
// pick, and the other taps, L and the weight L beta of a[n-2] are free.
static double level(int symbol) { return 2.0 * (symbol & 3) - 3.0; }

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

static double mse_beta(double snr_db, double alpha, double beta) {
  dm_chan_t *c = dm_chan_create(profile, 0, LANES);
  if (!c) fail("cannot open the channel");
  dm_chan_set_snr_db(c, snr_db);

  double design[TAPS], scale;
  if (dm_chan_design_target2_real(c, CURSOR, alpha, beta, design, &scale)) fail("design failed");
  double held = design[CURSOR - 1];

  // Second moments of (x[n + C - k] for every tap k, a[n], a[n-1], a[n-2])
  int64_t vectors = CAPTURE / LANES + 1;
  int64_t count   = vectors * LANES;
  double *x = (double *)malloc((size_t)count * sizeof(double));
  uint8_t *a = (uint8_t *)malloc((size_t)count);
  if (!x || !a) fail("out of memory");
  int8_t samples[LANES];
  for (int64_t v = 0; v < vectors; v++) {
    dm_chan_step(c, 0, NULL, samples);
    dm_chan_last_analog(c, x + v * LANES);
    for (int q = 0; q < LANES; q++) a[v * LANES + q] = (uint8_t)dm_chan_tx_symbol(c, v * LANES + q);
  }
  dm_chan_free(c);

  static double gram[REGRESSORS * REGRESSORS];
  memset(gram, 0, sizeof(gram));
  double  z[REGRESSORS];
  int64_t used = 0;
  for (int64_t n = 64; n < count - 64; n++) {
    for (int k = 0; k < TAPS; k++) z[k] = x[n + CURSOR - k];
    for (int d = 0; d < 3; d++) z[TAPS + d] = level(a[n - d]);
    for (int i = 0; i < REGRESSORS; i++)
      for (int j = 0; j <= i; j++) gram[i * REGRESSORS + j] += z[i] * z[j];
    used++;
  }
  for (int i = 0; i < REGRESSORS; i++)
    for (int j = 0; j <= i; j++) {
      gram[i * REGRESSORS + j] /= (double)used;
      gram[j * REGRESSORS + i] = gram[i * REGRESSORS + j];
    }
  free(x);
  free(a);

  // e = f + sum over free v[i] r[i], with r = x for the free taps, -(a + alpha a')
  // for L and -a'' for L beta, and f = x[C] + held x[C - 1]
  double row[REGRESSORS][REGRESSORS];
  int    size = 0;
  memset(row, 0, sizeof(row));
  for (int k = 0; k < TAPS; k++)
    if (k != CURSOR && k != CURSOR - 1) row[size++][k] = 1.0;
  row[size][TAPS]     = -1.0;
  row[size][TAPS + 1] = -alpha;
  size++;
  row[size++][TAPS + 2] = -1.0;
  double fixed[REGRESSORS] = {0};
  fixed[CURSOR]     = 1.0;
  fixed[CURSOR - 1] = held;

  double matrix[REGRESSORS * REGRESSORS];
  double vector[REGRESSORS];
  for (int i = 0; i < size; i++) {
    for (int j = 0; j < size; j++) {
      double sum = 0.0;
      for (int p = 0; p < REGRESSORS; p++)
        for (int q = 0; q < REGRESSORS; q++) sum += row[i][p] * row[j][q] * gram[p * REGRESSORS + q];
      matrix[i * size + j] = sum;
    }
    double sum = 0.0;
    for (int p = 0; p < REGRESSORS; p++)
      for (int q = 0; q < REGRESSORS; q++) sum += row[i][p] * fixed[q] * gram[p * REGRESSORS + q];
    vector[i] = -sum;
  }
  if (solve(matrix, vector, size)) fail("least squares failed");
  return vector[size - 1] / vector[size - 2];
}

// -----------------------------------------------------------------------------
// One profile
// -----------------------------------------------------------------------------
static point_t profile_point(double snr4, double alpha4) {
  point_t p;
  memset(&p, 0, sizeof(p));
  p.snr4   = snr4;
  p.alpha4 = alpha4;

  p.alpha  = alpha4;
  p.beta   = 0.0;
  p.snr_db = find_snr(snr4 - START_OFFSET, p.alpha, p.beta, DM_FLOAT_METRIC_SQUARED);
  for (int pick = 0; pick < PICKS; pick++) {
    double alpha, beta;
    pick_target(p.snr_db, &alpha, &beta);
    if (alpha == p.alpha && beta == p.beta) break;
    p.alpha  = alpha;
    p.beta   = beta;
    p.snr_db = find_snr(p.snr_db, p.alpha, p.beta, DM_FLOAT_METRIC_SQUARED);
  }
  p.snr_db = floor(100.0 * p.snr_db + 0.5) / 100.0;

  p.ber       = run(p.snr_db, p.alpha, p.beta, DM_FLOAT_METRIC_SQUARED, SYMBOLS);
  p.ber_beta0 = run(p.snr_db, p.alpha, 0.0, DM_FLOAT_METRIC_SQUARED, SYMBOLS);
  p.beta_mse  = mse_beta(p.snr_db, p.alpha, p.beta);
  p.ber_mse   = run(p.snr_db, p.alpha, fmin(fmax(p.beta_mse, -1.0), 1.0),
                    DM_FLOAT_METRIC_SQUARED, SYMBOLS);
  p.ber_abs   = run(p.snr_db, p.alpha, p.beta, DM_FLOAT_METRIC_ABSOLUTE, SYMBOLS);
  p.snr_abs   = find_snr(p.snr_db, p.alpha, p.beta, DM_FLOAT_METRIC_ABSOLUTE);
  p.snr_abs   = floor(100.0 * p.snr_abs + 0.5) / 100.0;
  return p;
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
// The four-state points file gives the starting alpha and the SNR that the
// gain is taken against. Without a profile only the header is printed.
static int read_points(const char *path, int wanted, double *snr, double *alpha) {
  FILE *in = fopen(path, "r");
  char  line[256];
  if (!in) return -1;
  while (fgets(line, sizeof(line), in)) {
    int  index;
    char name[32];
    if (line[0] == '#') continue;
    if (sscanf(line, "%d %31s %lf %lf", &index, name, snr, alpha) == 4 && index == wanted) {
      fclose(in);
      return 0;
    }
  }
  fclose(in);
  return -1;
}

static void header(void) {
  printf("# Generated by dv/model/gen_snr_points8.c, rerun with make snr-points-8\n");
  printf("# Double-precision eight-state MLSE on the MMSE design for 1 + alpha D + beta D^2,\n");
  printf("# cursor %d, precoder off, pi code 0. alpha and beta have the lowest BER on a grid\n",
         CURSOR);
  printf("# of %g (alpha 0 to 1, beta %g to %g) refined to %g, and snr_db gives that\n",
         COARSE_STEP, BETA_LOW, BETA_HIGH, FINE_STEP);
  printf("# receiver a BER of 1e-4. snr4 is the four-state point of snr_points.txt and gain\n");
  printf("# is snr4 - snr_db. At snr_db over %d symbols: ber is the receiver, ber_beta0\n",
         SYMBOLS);
  printf("# the same alpha with beta 0, ber_mse the receiver at beta_mse (the least-squares\n");
  printf("# beta with the main and first precursor taps and alpha held) and ber_abs the\n");
  printf("# absolute-error metric. snr_abs gives the absolute-error metric 1e-4.\n");
  printf("# profile  name      snr_db  alpha   beta     ber        snr4    gain   ber_beta0"
         "  beta_mse  ber_mse    ber_abs    snr_abs\n");
}

int main(int argc, char **argv) {
  if (argc < 2 || argc > 3) {
    fprintf(stderr, "usage: gen_snr_points8 snr_points.txt [profile]\n");
    return 2;
  }
  if (argc == 2) {
    header();
    return 0;
  }

  profile = atoi(argv[2]);
  double snr4, alpha4;
  if (profile < 0 || profile > 2 || read_points(argv[1], profile, &snr4, &alpha4))
    fail("no four-state point for the profile");

  point_t p = profile_point(snr4, alpha4);
  printf("  %-7d  %-8s  %6.2f  %.4f  %+.4f  %.3e  %6.2f  %5.2f  %.3e  %+.4f   %.3e  %.3e  %6.2f\n",
         profile, dm_chan_profile_name(profile), p.snr_db, p.alpha, p.beta, p.ber, p.snr4,
         p.snr4 - p.snr_db, p.ber_beta0, p.beta_mse, p.ber_mse, p.ber_abs, p.snr_abs);
  return 0;
}
