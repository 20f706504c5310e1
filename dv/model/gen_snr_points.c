// =============================================================================
// gen_snr_points.c : alpha and SNR for BER 1e-4 per profile
// =============================================================================
#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "dm_chan.h"
#include "dm_float.h"

#define CURSOR         8
#define TARGET_BER     1e-4
#define GRID_STEPS     16
#define GRID_SYMBOLS   2000000
#define SYMBOLS        6000000
#define RESOLUTION_DB  0.04
#define BRACKET_LOW    2.0
#define BRACKET_HIGH   1.0
#define START_OFFSET   1.0
#define START_ALPHA    0.5
#define PICKS          3

typedef struct {
  double snr_db;
  double alpha;
  double ber;
  double ber_alpha0;
  double ber_slicer;
} point_t;

// -----------------------------------------------------------------------------
// Runs
// -----------------------------------------------------------------------------
// Every run uses the profile's own seed, so the noise realisation only scales
// with the SNR, and the alpha grid compares receivers on the same samples.
static double mlse_run(int profile, double snr_db, double alpha, long symbols) {
  double ber = dm_float_mlse_ber(profile, 0, snr_db, CURSOR, alpha, 0, 0, symbols);
  if (ber < 0.0) {
    fprintf(stderr, "gen_snr_points: run failed, profile %d at %.2f dB\n", profile, snr_db);
    exit(1);
  }
  return ber;
}

static double slicer_run(int profile, double snr_db) {
  double ber = dm_float_ber(profile, 0, snr_db, CURSOR, 0, SYMBOLS);
  if (ber < 0.0) {
    fprintf(stderr, "gen_snr_points: slicer run failed, profile %d\n", profile);
    exit(1);
  }
  return ber;
}

// -----------------------------------------------------------------------------
// Alpha grid
// -----------------------------------------------------------------------------
// The lowest BER wins, and a tie goes to the smaller alpha
static double pick_alpha(int profile, double snr_db) {
  double best_alpha = 0.0;
  double best_ber   = 2.0;
  for (int step = 0; step <= GRID_STEPS; step++) {
    double alpha = (double)step / GRID_STEPS;
    double ber   = mlse_run(profile, snr_db, alpha, GRID_SYMBOLS);
    fprintf(stderr, "  %-8s %6.2f dB  alpha %.4f  BER %.3e\n", dm_chan_profile_name(profile),
            snr_db, alpha, ber);
    if (ber < best_ber) {
      best_ber   = ber;
      best_alpha = alpha;
    }
  }
  return best_alpha;
}

// -----------------------------------------------------------------------------
// Bisection
// -----------------------------------------------------------------------------
// The bracket starts around the given SNR and widens until it holds the
// target. The answer interpolates log BER between its ends.
static double find_snr(int profile, double start, double alpha) {
  double low      = start - BRACKET_LOW;
  double high     = start + BRACKET_HIGH;
  double low_ber  = mlse_run(profile, low, alpha, SYMBOLS);
  double high_ber = mlse_run(profile, high, alpha, SYMBOLS);

  while (low_ber <= TARGET_BER) {
    low -= BRACKET_LOW;
    low_ber = mlse_run(profile, low, alpha, SYMBOLS);
  }
  while (high_ber > TARGET_BER) {
    high += BRACKET_HIGH;
    high_ber = mlse_run(profile, high, alpha, SYMBOLS);
  }

  while (high - low > RESOLUTION_DB) {
    double middle = 0.5 * (low + high);
    double ber    = mlse_run(profile, middle, alpha, SYMBOLS);
    fprintf(stderr, "  %-8s %6.2f dB  alpha %.4f  BER %.3e\n", dm_chan_profile_name(profile),
            middle, alpha, ber);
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
// One profile
// -----------------------------------------------------------------------------
// The SNR is found for a first alpha, and alpha is picked again at every new
// SNR until the pick stands, at most PICKS times.
static point_t profile_point(int profile) {
  point_t point;
  double  start = dm_chan_profile_snr_ber1e4(profile) - START_OFFSET;

  point.alpha  = START_ALPHA;
  point.snr_db = find_snr(profile, start, point.alpha);
  for (int pick = 0; pick < PICKS; pick++) {
    double again = pick_alpha(profile, point.snr_db);
    if (again == point.alpha) break;
    point.alpha  = again;
    point.snr_db = find_snr(profile, point.snr_db, point.alpha);
  }

  double snr       = floor(100.0 * point.snr_db + 0.5) / 100.0;
  point.snr_db     = snr;
  point.ber        = mlse_run(profile, snr, point.alpha, SYMBOLS);
  point.ber_alpha0 = mlse_run(profile, snr, 0.0, SYMBOLS);
  point.ber_slicer = slicer_run(profile, snr);
  fprintf(stderr, "%s: alpha %.4f SNR %.2f dB, BER %.3e, alpha 0 %.3e, slicer %.3e\n",
          dm_chan_profile_name(profile), point.alpha, snr, point.ber, point.ber_alpha0,
          point.ber_slicer);
  return point;
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(int argc, char **argv) {
  FILE   *out = stdout;
  point_t points[3];
  if (argc > 2) {
    fprintf(stderr, "usage: gen_snr_points [output file]\n");
    return 2;
  }

  for (int profile = 0; profile < 3; profile++) points[profile] = profile_point(profile);

  if (argc == 2 && !(out = fopen(argv[1], "w"))) {
    perror(argv[1]);
    return 1;
  }
  fprintf(out, "# Generated by dv/model/gen_snr_points.c, rerun with make snr-points\n");
  fprintf(out, "# Double-precision MLSE receiver on the MMSE design for 1 + alpha D, cursor %d,\n",
          CURSOR);
  fprintf(out, "# precoder off, pi code 0. alpha has the lowest BER on a grid of 1/%d, and\n",
          GRID_STEPS);
  fprintf(out, "# snr_db gives that receiver a BER of 1e-4. The BER columns are measured at\n");
  fprintf(out, "# snr_db over %d symbols: the receiver, the MLSE at alpha 0 and the slicer\n",
          SYMBOLS);
  fprintf(out, "# at alpha 0.\n");
  fprintf(out, "# profile  name      snr_db  alpha   ber        ber_alpha0  ber_slicer\n");
  for (int profile = 0; profile < 3; profile++) {
    const point_t *p = &points[profile];
    fprintf(out, "  %-7d  %-8s  %6.2f  %.4f  %.3e  %.3e   %.3e\n", profile,
            dm_chan_profile_name(profile), p->snr_db, p->alpha, p->ber, p->ber_alpha0,
            p->ber_slicer);
  }
  if (out != stdout) fclose(out);
  return 0;
}
