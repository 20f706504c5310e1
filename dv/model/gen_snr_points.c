// =============================================================================
// gen_snr_points.c : SNR for BER 1e-4 of the float MLSE receiver
// =============================================================================
#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "dm_chan.h"
#include "dm_float.h"

#define CURSOR         8
#define TARGET_BER     1e-4
#define TRAIN_SYMBOLS  400000
#define SYMBOLS        6000000
#define RESOLUTION_DB  0.04
#define BRACKET_LOW    4.0
#define BRACKET_HIGH   1.0

// Every run uses the profile's own seed, so the noise realisation only scales
// with the SNR and the ratio falls steadily along the bisection.
static double run(int profile, double snr_db) {
  double ber = dm_float_mlse_ber(profile, 0, snr_db, CURSOR, 0, TRAIN_SYMBOLS, SYMBOLS);
  if (ber < 0.0) {
    fprintf(stderr, "gen_snr_points: run failed, profile %d at %.2f dB\n", profile, snr_db);
    exit(1);
  }
  fprintf(stderr, "  %-8s %6.2f dB  BER %.3e\n", dm_chan_profile_name(profile), snr_db, ber);
  return ber;
}

// -----------------------------------------------------------------------------
// Bisection
// -----------------------------------------------------------------------------
// The bracket starts around the slicer point of the profile and widens until
// it holds the target. The answer interpolates log BER between its ends.
static double find_snr(int profile) {
  double start     = dm_chan_profile_snr_ber1e4(profile);
  double low       = start - BRACKET_LOW;
  double high      = start + BRACKET_HIGH;
  double low_ber   = run(profile, low);
  double high_ber  = run(profile, high);

  while (low_ber <= TARGET_BER) {
    low -= BRACKET_LOW;
    low_ber = run(profile, low);
  }
  while (high_ber > TARGET_BER) {
    high += BRACKET_HIGH;
    high_ber = run(profile, high);
  }

  while (high - low > RESOLUTION_DB) {
    double middle = 0.5 * (low + high);
    double ber    = run(profile, middle);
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
// Main
// -----------------------------------------------------------------------------
int main(int argc, char **argv) {
  FILE *out = stdout;
  if (argc > 2) {
    fprintf(stderr, "usage: gen_snr_points [output file]\n");
    return 2;
  }

  double snr[3];
  for (int profile = 0; profile < 3; profile++) snr[profile] = find_snr(profile);

  if (argc == 2 && !(out = fopen(argv[1], "w"))) {
    perror(argv[1]);
    return 1;
  }
  fprintf(out, "# Written by dv/model/gen_snr_points.c, rerun with make snr-points\n");
  fprintf(out, "# SNR for BER 1e-4 of the double-precision MLSE receiver, cursor %d, "
               "precoder off, pi code 0\n",
          CURSOR);
  fprintf(out, "# profile  name      snr_db\n");
  for (int profile = 0; profile < 3; profile++)
    fprintf(out, "  %-7d  %-8s  %6.2f\n", profile, dm_chan_profile_name(profile), snr[profile]);
  if (out != stdout) fclose(out);
  return 0;
}
