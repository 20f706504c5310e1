// =============================================================================
// gen_presets.c : FFE preset family for cold start
// =============================================================================
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dm_bt.h"
#include "dm_chan.h"

// -----------------------------------------------------------------------------
// Design settings
// -----------------------------------------------------------------------------
#define PRESETS          4
#define TAPS             DM_CHAN_TAPS
#define CURSOR           8
#define LEVEL_SCALE      64.0
#define LSB_PER_LEVEL    36.0
#define DESIGN_SNR_DB    19.0
#define SYMBOL_POWER     5.0
#define PULSE_PRE        8
#define PULSE_POST       24
#define PULSE_SPAN       (PULSE_PRE + PULSE_POST + 1)
#define PI               3.14159265358979323846
#define SQRT2            1.41421356237309504880

// -3 dB bandwidth of set i in baud, widest first
#define WIDEST_BANDWIDTH 0.37
#define BANDWIDTH_STEP   0.8

static double bandwidth(int set) { return WIDEST_BANDWIDTH * pow(BANDWIDTH_STEP, set); }

// -----------------------------------------------------------------------------
// Parametric channel
// -----------------------------------------------------------------------------
// One-UI NRZ pulse through a Gaussian low-pass with its -3 dB corner at fc
// baud. The pulse is symmetric, so its peak lies at t = 0.
static double pulse_raw(double t, double fc) {
  double sigma = sqrt(log(2.0)) / (2.0 * PI * fc);
  return 0.5 * (erfc(-(t + 0.5) / (sigma * SQRT2)) - erfc(-(t - 0.5) / (sigma * SQRT2)));
}

static void sampled_pulse(double fc, double *h) {
  for (int j = 0; j < PULSE_SPAN; j++) h[j] = pulse_raw(j - PULSE_PRE, fc);
}

static double response_at(const double *h, int lag) {
  int j = lag + PULSE_PRE;
  return (j >= 0 && j < PULSE_SPAN) ? h[j] : 0.0;
}

// -----------------------------------------------------------------------------
// MMSE design
// -----------------------------------------------------------------------------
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

// Taps follow y[n] = sum c[k] x[n + CURSOR - k], target 1 + 0D. The noise
// loading is white noise at DESIGN_SNR_DB plus the quantizer.
static int design_set(double fc, int *coef) {
  double h[PULSE_SPAN];
  sampled_pulse(fc, h);
  for (int j = 0; j < PULSE_SPAN; j++) h[j] *= LSB_PER_LEVEL;

  double noise  = SYMBOL_POWER / pow(10.0, DESIGN_SNR_DB / 10.0) * LSB_PER_LEVEL * LSB_PER_LEVEL + 1.0 / 12.0;
  double matrix[TAPS * TAPS];
  double vector[TAPS];
  for (int k = 0; k < TAPS; k++) {
    for (int l = 0; l < TAPS; l++) {
      double sum = 0.0;
      for (int j = -PULSE_PRE - TAPS; j <= PULSE_POST + TAPS; j++)
        sum += response_at(h, CURSOR - k - j) * response_at(h, CURSOR - l - j);
      matrix[k * TAPS + l] = SYMBOL_POWER * sum + (k == l ? noise : 0.0);
    }
    vector[k] = SYMBOL_POWER * response_at(h, CURSOR - k);
  }
  if (solve_spd(matrix, vector, TAPS)) return -1;

  // Unbiased scale of y = sum c x / 64 set to LEVEL_SCALE
  double gain = 0.0;
  for (int k = 0; k < TAPS; k++) gain += vector[k] * response_at(h, CURSOR - k);
  double factor = 64.0 * LEVEL_SCALE / gain;
  for (int k = 0; k < TAPS; k++) {
    double v = floor(vector[k] * factor + 0.5);
    if (v > 511.0 || v < -512.0) return -1;
    coef[k] = (int)v;
  }
  return 0;
}

// -----------------------------------------------------------------------------
// Output files
// -----------------------------------------------------------------------------
static int write_package(const char *path, int coef[PRESETS][TAPS]) {
  FILE *f = fopen(path, "w");
  if (!f) return -1;
  fprintf(f, "// =============================================================================\n");
  fprintf(f, "// dm_preset_pkg.sv : reset values of the FFE preset list\n");
  fprintf(f, "// =============================================================================\n");
  fprintf(f, "// Written by dv/model/gen_presets.c (make presets). Do not edit by hand.\n\n");
  fprintf(f, "package dm_preset_pkg;\n");
  fprintf(f, "  import dm_pkg::*;\n\n");
  fprintf(f, "  function automatic coef_set_t preset_set(input logic [CURSOR_W-1:0] cursor, input int taps[TAPS]);\n");
  fprintf(f, "    coef_set_t set;\n");
  fprintf(f, "    set.cursor = cursor;\n");
  fprintf(f, "    for (int k = 0; k < TAPS; k++) begin\n");
  fprintf(f, "      set.coef[k] = COEF_W'(taps[k]);\n");
  fprintf(f, "    end\n");
  fprintf(f, "    return set;\n");
  fprintf(f, "  endfunction\n\n");
  fprintf(f, "  // Gaussian low-pass bandwidth in baud, widest first\n");
  for (int i = 0; i < PRESETS; i++) {
    fprintf(f, "  localparam int TAPS_%d[TAPS] = '{  // %.3f baud\n", i, bandwidth(i));
    for (int row = 0; row < 2; row++) {
      fprintf(f, "     ");
      for (int k = row * 16; k < row * 16 + 16; k++)
        fprintf(f, " %4d%s", coef[i][k], k == TAPS - 1 ? "" : ",");
      fprintf(f, "\n");
    }
    fprintf(f, "  };\n\n");
  }
  fprintf(f, "  localparam coef_set_t PRESET_RESET[PRESETS] = '{\n");
  for (int i = 0; i < PRESETS; i++)
    fprintf(f, "      preset_set(%d, TAPS_%d)%s\n", CURSOR, i, i == PRESETS - 1 ? "" : ",");
  fprintf(f, "  };\n\n");
  fprintf(f, "endpackage\n");
  return fclose(f);
}

static int write_header(const char *path, int coef[PRESETS][TAPS]) {
  FILE *f = fopen(path, "w");
  if (!f) return -1;
  fprintf(f, "// =============================================================================\n");
  fprintf(f, "// dm_presets.h : reset values of the FFE preset list\n");
  fprintf(f, "// =============================================================================\n");
  fprintf(f, "// Written by dv/model/gen_presets.c (make presets). Do not edit by hand.\n");
  fprintf(f, "#ifndef DM_PRESETS_H\n");
  fprintf(f, "#define DM_PRESETS_H\n\n");
  fprintf(f, "#define DM_PRESETS %d\n\n", PRESETS);
  fprintf(f, "// 32 taps, then the cursor\n");
  fprintf(f, "static const int dm_preset_reset[DM_PRESETS][33] = {\n");
  for (int i = 0; i < PRESETS; i++) {
    fprintf(f, "  {");
    for (int k = 0; k < TAPS; k++) fprintf(f, "%d, ", coef[i][k]);
    fprintf(f, "%d},\n", CURSOR);
  }
  fprintf(f, "};\n\n");
  fprintf(f, "#endif\n");
  return fclose(f);
}

// -----------------------------------------------------------------------------
// Lock-test check on the channel profiles
// -----------------------------------------------------------------------------
#define CHECK_LANES      224
#define CHECK_VECTORS    256
#define CHECK_SKIP       2
#define CHECK_PROFILES   3
#define SLICER_MARGIN    25

// Fraction of positions the lock test calls unreliable, with the slicer on
// derived thresholds at S = mean |y| / 2 of the run
static double unreliable_fraction(const int16_t *y, long count, int *level_scale) {
  double magnitude = 0.0;
  for (long n = 0; n < count; n++) magnitude += abs(y[n]);
  int scale = (int)floor(magnitude / count / 2.0 + 0.5);
  *level_scale = scale;
  int bound = scale - ((3 * scale) >> 3);

  int low, middle, high;
  dm_bt_derived_thresholds(scale, &low, &middle, &high);

  long bad = 0;
  for (long n = 0; n < count; n++) {
    int rel;
    int symbol = dm_bt_slice(y[n], low, middle, high, SLICER_MARGIN, &rel);
    int target = scale * (2 * symbol - 3);
    if (!rel || abs(y[n] - target) > bound) bad++;
  }
  return (double)bad / count;
}

static int read_snr_points(const char *path, double *snr_db) {
  FILE *f = fopen(path, "r");
  if (!f) return -1;
  char line[256];
  int  found = 0;
  while (fgets(line, sizeof(line), f)) {
    int    profile;
    char   name[32];
    double snr;
    if (line[0] == '#') continue;
    if (sscanf(line, "%d %31s %lf", &profile, name, &snr) == 3 && profile >= 0 && profile < CHECK_PROFILES) {
      snr_db[profile] = snr;
      found |= 1 << profile;
    }
  }
  fclose(f);
  return found == (1 << CHECK_PROFILES) - 1 ? 0 : -1;
}

static int check(const char *snr_path, int coef[PRESETS][TAPS]) {
  double snr_db[CHECK_PROFILES];
  if (read_snr_points(snr_path, snr_db)) {
    fprintf(stderr, "gen_presets: cannot read %s\n", snr_path);
    return -1;
  }

  long     count = (long)(CHECK_VECTORS - CHECK_SKIP) * CHECK_LANES;
  int8_t  *x     = malloc((size_t)CHECK_VECTORS * CHECK_LANES);
  int16_t *y     = malloc(sizeof(int16_t) * (size_t)count);
  if (!x || !y) return -1;

  printf("Unreliable early-tap positions at the best pi code (with its S) and mean over all codes\n");
  printf("%-8s %6s", "profile", "SNR");
  for (int i = 0; i < PRESETS; i++) printf("  best %d  code    S  mean %d", i, i);
  printf("\n");

  for (int profile = 0; profile < CHECK_PROFILES; profile++) {
    double best[PRESETS], mean[PRESETS];
    int    best_code[PRESETS], best_scale[PRESETS];
    for (int i = 0; i < PRESETS; i++) {
      best[i] = 2.0;
      mean[i] = 0.0;
    }

    for (int code = 0; code < DM_CHAN_PI_STEPS; code++) {
      dm_chan_t *c = dm_chan_create(profile, 0, CHECK_LANES);
      if (!c) return -1;
      dm_chan_set_snr_db(c, snr_db[profile]);
      for (int v = 0; v < CHECK_VECTORS; v++) dm_chan_step(c, code, NULL, x + (size_t)v * CHECK_LANES);
      dm_chan_free(c);

      // y[n] = sum c[k] x[n + CURSOR - k], the first vectors fill the taps
      for (int i = 0; i < PRESETS; i++) {
        for (long n = 0; n < count; n++) {
          long    at  = n + (long)CHECK_SKIP * CHECK_LANES;
          int64_t sum = 0;
          for (int k = 0; k < TAPS; k++) sum += coef[i][k] * x[at + CURSOR - k];
          y[n] = (int16_t)dm_bt_ffe_round(sum);
        }
        int    scale;
        double fraction = unreliable_fraction(y, count, &scale);
        mean[i] += fraction / DM_CHAN_PI_STEPS;
        if (fraction < best[i]) {
          best[i]       = fraction;
          best_code[i]  = code;
          best_scale[i] = scale;
        }
      }
    }

    printf("%-8s %6.2f", dm_chan_profile_name(profile), snr_db[profile]);
    for (int i = 0; i < PRESETS; i++)
      printf("  %4.1f %%  %4d  %3d  %4.1f %%", 100.0 * best[i], best_code[i], best_scale[i], 100.0 * mean[i]);
    printf("\n");
  }
  free(x);
  free(y);
  return 0;
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(int argc, char **argv) {
  int coef[PRESETS][TAPS];
  for (int i = 0; i < PRESETS; i++) {
    if (design_set(bandwidth(i), coef[i])) {
      fprintf(stderr, "gen_presets: design failed at %.3f baud\n", bandwidth(i));
      return 1;
    }
  }

  if (argc == 3 && strcmp(argv[1], "--check") == 0) return check(argv[2], coef) ? 1 : 0;
  if (argc != 3) {
    fprintf(stderr, "usage: gen_presets <package.sv> <header.h>\n"
                    "       gen_presets --check <snr_points.txt>\n");
    return 2;
  }

  if (write_package(argv[1], coef) || write_header(argv[2], coef)) {
    fprintf(stderr, "gen_presets: cannot write the output files\n");
    return 1;
  }
  for (int i = 0; i < PRESETS; i++) {
    printf("preset %d  %.3f baud ", i, bandwidth(i));
    for (int k = 0; k < 16; k++) printf(" %d", coef[i][k]);
    printf("\n");
  }
  return 0;
}
