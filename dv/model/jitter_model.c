// =============================================================================
// jitter_model.c : jitter transfer of the bit-true clock recovery
// =============================================================================
#include <complex.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dm_bt.h"
#include "dm_chan.h"
#include "dm_lane_regs.h"

#define LANES          224
#define CURSOR         8
#define RESET_CYCLES   4
#define LOCK_LIMIT     100000
#define POINTS_MAX     32
#define OVERRIDES_MAX  8
#define PI             3.14159265358979323846

// -----------------------------------------------------------------------------
// Cold-start settings
// -----------------------------------------------------------------------------
#define COLD_MARGIN    25
#define COLD_LOS_LOW   16
#define COLD_LOS_HIGH  24

static const int cold_preset[DM_BT_TAPS] = {
  0, 0, 0, 0, 0, 0, 2, -18, 150, -22, 3, -1, 0, 0, 0, 0,
  0, 0, 0, 0, 0, 0, 0,   0,   0,   0, 0,  0, 0, 0, 0, 0,
};

// Sinusoidal jitter frequencies in cycles per symbol, lowest first. The
// lowest sits far below the loop bandwidth and gives the phase reference.
static const double default_freqs[] = {
  2.5e-7, 5.0e-7, 1.0e-6, 1.5e-6, 2.0e-6, 3.0e-6, 4.0e-6, 5.0e-6,
  6.0e-6, 8.0e-6, 1.0e-5, 1.5e-5, 2.0e-5, 3.0e-5, 5.0e-5, 1.0e-4,
};

typedef struct {
  int         profile;
  int         states;
  double      snr_db;
  int         snr_given;
  const char *points;
  int         points_given;
  double      amplitude;
  int         kp;
  int         ki;
  int         log2;
  int         dither;
  int         preset_profile;
  long        settle;
  long        measure;
  double      periods;
  int         freq_count;
  double      freqs[POINTS_MAX];
  int         overrides;
  uint32_t    override_addr[OVERRIDES_MAX];
  uint32_t    override_value[OVERRIDES_MAX];
} settings_t;

typedef struct {
  const char *name;
  uint32_t    addr;
} name_t;

static const name_t names[] = {
  {"ADAPT_CTRL", DM_ADAPT_CTRL}, {"ADAPT_INIT", DM_ADAPT_INIT}, {"CDR_CTRL", DM_CDR_CTRL},
  {"CDR_GAIN", DM_CDR_GAIN},     {"LEVEL_CTRL", DM_LEVEL_CTRL}, {"SEQ_LOCK", DM_SEQ_LOCK},
  {"SEQ_TIME", DM_SEQ_TIME},
};

typedef struct {
  uint32_t addr;
  uint32_t value;
} write_t;

static write_t writes[128];
static int     write_count;

static void queue(uint32_t addr, uint32_t value) {
  writes[write_count].addr  = addr;
  writes[write_count].value = value;
  write_count++;
}

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
static void usage(void) {
  fprintf(stderr,
          "usage: jitter_model [options]\n"
          "  --profile N       channel profile 0 short, 1 long, 2 jittery (0)\n"
          "  --states 4|8      MLSE_STATES of the lane build (4)\n"
          "  --snr DB          SNR, default the profile's point in --points\n"
          "  --points FILE     SNR points (dv/tests/cases/snr_points.txt, or\n"
          "                    dv/tests/cases/snr_points_8.txt with --states 8)\n"
          "  --amplitude UI    sinusoidal jitter amplitude (0.05)\n"
          "  --gain KP,KI      CDR_GAIN.KP_TRK and KI_TRK (reset values)\n"
          "  --log2 N          CDR_CTRL.UPDATE_LOG2 (reset value)\n"
          "  --dither 0|1      ADAPT_CTRL.DITHER (reset value)\n"
          "  --preset-profile N  preset designed on profile N instead of the cold-start preset\n"
          "  --settle N        cycles after lock before the first point (100000)\n"
          "  --measure N       cycles of each point at least (40000)\n"
          "  --periods X       jitter periods of each point at least (20)\n"
          "  --freqs F,F,...   jitter frequencies in cycles per symbol, lowest first\n"
          "  --reg NAME=VALUE  register written after the others, NAME or hex address\n");
  exit(2);
}

static uint32_t reg_address(const char *text) {
  for (size_t i = 0; i < sizeof(names) / sizeof(names[0]); i++)
    if (!strcmp(names[i].name, text)) return names[i].addr;
  char *end;
  unsigned long value = strtoul(text, &end, 16);
  if (*end || value >= DM_MAP_SIZE) {
    fprintf(stderr, "jitter_model: unknown register %s\n", text);
    exit(2);
  }
  return (uint32_t)value;
}

static void parse(settings_t *s, int argc, char **argv) {
  memset(s, 0, sizeof(*s));
  s->states         = 4;
  s->points         = "dv/tests/cases/snr_points.txt";
  s->amplitude      = 0.05;
  s->kp             = -1;
  s->ki             = -1;
  s->log2           = -1;
  s->dither         = -1;
  s->preset_profile = -1;
  s->settle         = 100000;
  s->measure        = 40000;
  s->periods        = 20.0;
  s->freq_count     = (int)(sizeof(default_freqs) / sizeof(default_freqs[0]));
  memcpy(s->freqs, default_freqs, sizeof(default_freqs));

  for (int i = 1; i < argc; i++) {
    if (i + 1 >= argc) usage();
    const char *key = argv[i], *value = argv[++i];
    if (!strcmp(key, "--profile")) s->profile = atoi(value);
    else if (!strcmp(key, "--snr")) s->snr_db = atof(value), s->snr_given = 1;
    else if (!strcmp(key, "--states")) s->states = atoi(value);
    else if (!strcmp(key, "--points")) s->points = value, s->points_given = 1;
    else if (!strcmp(key, "--amplitude")) s->amplitude = atof(value);
    else if (!strcmp(key, "--gain")) {
      if (sscanf(value, "%d,%d", &s->kp, &s->ki) != 2) usage();
    }
    else if (!strcmp(key, "--log2")) s->log2 = atoi(value);
    else if (!strcmp(key, "--dither")) s->dither = atoi(value);
    else if (!strcmp(key, "--preset-profile")) s->preset_profile = atoi(value);
    else if (!strcmp(key, "--settle")) s->settle = atol(value);
    else if (!strcmp(key, "--measure")) s->measure = atol(value);
    else if (!strcmp(key, "--periods")) s->periods = atof(value);
    else if (!strcmp(key, "--freqs")) {
      char *text = (char *)value, *end;
      s->freq_count = 0;
      while (*text && s->freq_count < POINTS_MAX) {
        s->freqs[s->freq_count++] = strtod(text, &end);
        if (end == text) usage();
        text = *end == ',' ? end + 1 : end;
      }
    } else if (!strcmp(key, "--reg")) {
      char name[64];
      const char *equals = strchr(value, '=');
      if (!equals || equals - value >= (long)sizeof(name) || s->overrides == OVERRIDES_MAX) usage();
      memcpy(name, value, (size_t)(equals - value));
      name[equals - value] = 0;
      s->override_addr[s->overrides] = reg_address(name);
      s->override_value[s->overrides] = (uint32_t)strtoul(equals + 1, NULL, 0);
      s->overrides++;
    } else usage();
  }
  if (s->profile < 0 || s->profile > 2 || s->amplitude <= 0.0 || s->freq_count < 2) usage();
  if (s->states != 4 && s->states != 8) usage();
  if (s->states == 8 && !s->points_given) s->points = "dv/tests/cases/snr_points_8.txt";
  if ((s->kp >= 0 && (s->kp > 31 || s->ki < 0 || s->ki > 31)) || s->log2 > 4) usage();
}

static double read_point(const char *path, int profile) {
  FILE  *file = fopen(path, "r");
  char   line[256], name[64];
  int    number;
  double value;
  if (!file) {
    fprintf(stderr, "jitter_model: cannot open %s\n", path);
    exit(1);
  }
  while (fgets(line, sizeof(line), file)) {
    if (line[0] == '#') continue;
    if (sscanf(line, "%d %63s %lf", &number, name, &value) == 3 && number == profile) {
      fclose(file);
      return value;
    }
  }
  fclose(file);
  fprintf(stderr, "jitter_model: no SNR for profile %d in %s\n", profile, path);
  exit(1);
}

// -----------------------------------------------------------------------------
// Programming
// -----------------------------------------------------------------------------
static void program(const settings_t *s, const int *coef) {
  uint32_t ctrl = DM_CTRL_OUT_EN | DM_CTRL_PRBS_EN | DM_CTRL_COEF_OWNER;

  write_count = 0;
  for (int k = 0; k < DM_BT_TAPS; k++) queue(DM_STAGING_COEF(k), (uint32_t)coef[k] & DM_COEF_MASK);
  queue(DM_STAGING_CURSOR, CURSOR);
  queue(DM_COEF_CMD, DM_COEF_CMD_PUBLISH);
  queue(DM_SLICER_CFG, (DM_SLICER_CFG_RESET & ~DM_SLICER_CFG_MARGIN_MASK) |
                           (uint32_t)COLD_MARGIN << DM_SLICER_CFG_MARGIN_LSB);
  queue(DM_DP_CTRL, DM_DP_CTRL_THR_DERIVED);
  queue(DM_UPDATE, DM_UPDATE_APPLY);
  queue(DM_LOS_THRESH, (uint32_t)COLD_LOS_LOW | (uint32_t)COLD_LOS_HIGH << DM_LOS_THRESH_HIGH_LSB);
  queue(DM_CTRL, ctrl);
  queue(DM_SEQ_CTRL, DM_SEQ_CTRL_AUTO | DM_SEQ_CTRL_MLSE | DM_SEQ_CTRL_TRACK);

  if (s->kp >= 0) {
    uint32_t gain = (DM_CDR_GAIN_RESET & ~(DM_CDR_GAIN_KP_TRK_MASK | DM_CDR_GAIN_KI_TRK_MASK)) |
                    (uint32_t)s->kp << DM_CDR_GAIN_KP_TRK_LSB | (uint32_t)s->ki << DM_CDR_GAIN_KI_TRK_LSB;
    queue(DM_CDR_GAIN, gain);
  }
  if (s->log2 >= 0)
    queue(DM_CDR_CTRL, (DM_CDR_CTRL_RESET & ~DM_CDR_CTRL_UPDATE_LOG2_MASK) |
                           (uint32_t)s->log2 << DM_CDR_CTRL_UPDATE_LOG2_LSB);
  if (s->dither >= 0)
    queue(DM_ADAPT_CTRL, (DM_ADAPT_CTRL_RESET & ~DM_ADAPT_CTRL_DITHER) |
                             (s->dither ? DM_ADAPT_CTRL_DITHER : 0u));
  for (int i = 0; i < s->overrides; i++) queue(s->override_addr[i], s->override_value[i]);
  queue(DM_UPDATE, DM_UPDATE_APPLY);
  queue(DM_CTRL, ctrl | DM_CTRL_LANE_EN);
}

// -----------------------------------------------------------------------------
// Least-squares fit
// -----------------------------------------------------------------------------
// The phase is fitted with sin, cos, a constant and a slope, so the slow
// wander of the loop does not leak into the jitter component.
typedef struct {
  double normal[4][4];
  double right[4];
} fit_t;

static void fit_add(fit_t *f, double omega_n, double t, double phase) {
  double basis[4] = {sin(omega_n), cos(omega_n), 1.0, t};
  for (int i = 0; i < 4; i++) {
    for (int j = 0; j < 4; j++) f->normal[i][j] += basis[i] * basis[j];
    f->right[i] += basis[i] * phase;
  }
}

static double complex fit_solve(fit_t *f) {
  double a[4][5];
  for (int i = 0; i < 4; i++) {
    memcpy(a[i], f->normal[i], sizeof(f->normal[i]));
    a[i][4] = f->right[i];
  }
  for (int col = 0; col < 4; col++) {
    int pivot = col;
    for (int row = col + 1; row < 4; row++)
      if (fabs(a[row][col]) > fabs(a[pivot][col])) pivot = row;
    for (int k = 0; k < 5; k++) {
      double swap = a[col][k];
      a[col][k] = a[pivot][k];
      a[pivot][k] = swap;
    }
    for (int row = 0; row < 4; row++) {
      if (row == col || a[col][col] == 0.0) continue;
      double ratio = a[row][col] / a[col][col];
      for (int k = col; k < 5; k++) a[row][k] -= ratio * a[col][k];
    }
  }
  return a[0][4] / a[0][0] + I * (a[1][4] / a[1][1]);
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
// The code follows the negated jitter. The phase of the jitter itself is not
// known, so the lowest point is taken as H = |H| at 0 degrees and the others
// are referred to it.
static int run(const settings_t *s) {
  dm_chan_t *chan  = dm_chan_create(s->profile, 1, LANES);
  dm_bt_t   *model = dm_bt_create(LANES);
  if (!chan || !model) return 1;
  dm_bt_set_states(model, s->states);
  dm_chan_set_snr_db(chan, s->snr_db);
  dm_chan_set_sj(chan, 0.0, 0.0);

  int coef[DM_BT_TAPS];
  memcpy(coef, cold_preset, sizeof(coef));
  if (s->preset_profile >= 0) {
    dm_chan_t *design = dm_chan_create(s->preset_profile, 1, LANES);
    int scale;
    if (!design || dm_chan_design_ffe(design, CURSOR, coef, &scale)) return 1;
    dm_chan_free(design);
  }
  program(s, coef);

  int8_t  samples[LANES];
  int64_t enable = -1, lock = -1;
  int     next_write = 0;
  int     point = -1;
  int     freq_at_lock = 0;
  int64_t point_start = 0, point_end = 0, measure_start = 0;
  uint32_t relocks = 0;
  fit_t   fit;
  double complex response[POINTS_MAX], reference = 1.0;

  printf("profile %s  states %d  SNR %.2f dB  width %d  amplitude %.3f UI  CDR_GAIN 0x%08x  "
         "UPDATE_LOG2 %d  DITHER %d\n",
         dm_chan_profile_name(s->profile), s->states, s->snr_db, LANES, s->amplitude,
         s->kp >= 0 ? (DM_CDR_GAIN_RESET & 0xFFFFu) | (uint32_t)s->kp << 16 | (uint32_t)s->ki << 24
                    : DM_CDR_GAIN_RESET,
         s->log2 >= 0 ? s->log2
                      : (int)((DM_CDR_CTRL_RESET & DM_CDR_CTRL_UPDATE_LOG2_MASK) >> DM_CDR_CTRL_UPDATE_LOG2_LSB),
         s->dither >= 0 ? s->dither : (DM_ADAPT_CTRL_RESET & DM_ADAPT_CTRL_DITHER) != 0);
  for (int i = 0; i < s->overrides; i++)
    printf("register 0x%03x written 0x%08x\n", s->override_addr[i], s->override_value[i]);
  printf("%12s %12s %10s %10s %9s %9s %10s\n", "f/symbol", "f (MHz)", "period", "|H| (dB)",
         "arg (deg)", "|1-H| dB", "error (UI)");

  for (int64_t cycle = 0;; cycle++) {
    int reset = cycle < RESET_CYCLES;
    dm_bt_begin(model, !reset, !reset);
    if (!reset && next_write < write_count) {
      uint32_t prdata, mask;
      int      err, known;
      dm_bt_apb(model, 1, writes[next_write].addr, writes[next_write].value, 0xF, &prdata, &mask,
                &err, &known);
      if (err) fprintf(stderr, "jitter_model: write to 0x%03x refused\n", writes[next_write].addr);
      if (++next_write == write_count) enable = cycle;
    }

    // next point: new jitter frequency, settle, then fit
    if (lock >= 0 && cycle == point_end) {
      if (point >= 0) {
        double complex c = fit_solve(&fit);
        if (point == 0) reference = -c / cabs(c);
        response[point] = c / (-s->amplitude * reference);
        double f = s->freqs[point];
        double complex h = response[point];
        printf("%12.3e %12.3f %10.1f %10.3f %9.1f %9.3f %10.4f\n", f, f * 107.52e3,
               1.0 / (f * LANES), 20.0 * log10(cabs(h)), carg(h) * 180.0 / PI,
               20.0 * log10(cabs(1.0 - h)), s->amplitude * cabs(1.0 - h));
        fflush(stdout);
      }
      if (++point == s->freq_count) break;
      double period = 1.0 / (s->freqs[point] * LANES);
      long   settle = (long)fmax(4000.0, 2.0 * period);
      long   length = (long)fmax((double)s->measure, s->periods * period);
      dm_chan_set_sj(chan, s->amplitude, s->freqs[point]);
      point_start   = cycle;
      measure_start = cycle + settle;
      point_end     = measure_start + length;
      memset(&fit, 0, sizeof(fit));
    }

    double n = (double)dm_chan_vector_count(chan) * LANES + LANES / 2;
    dm_chan_step(chan, dm_bt_pi_code(model), NULL, samples);
    dm_bt_sample(model, samples);

    if (point >= 0 && cycle >= measure_start)
      fit_add(&fit, 2.0 * PI * s->freqs[point] * n, (double)(cycle - point_start) / 65536.0,
              dm_chan_phase_ui(chan));

    int state = dm_bt_seq_state(model);
    if (state == 6 && lock < 0 && enable >= 0) {
      lock         = cycle;
      relocks      = dm_bt_seq_relocks(model);
      freq_at_lock = dm_bt_cdr_freq(model);
      point_end = cycle + s->settle;
    }
    if (lock < 0 && enable >= 0 && cycle - enable > LOCK_LIMIT) {
      fprintf(stderr, "jitter_model: no lock within %d cycles\n", LOCK_LIMIT);
      return 1;
    }
    dm_bt_end(model, 1);
  }

  double peak = -1e9, peak_freq = 0.0;
  for (int i = 0; i < s->freq_count; i++) {
    double db = 20.0 * log10(cabs(response[i]));
    if (db > peak) peak = db, peak_freq = s->freqs[i];
  }
  printf("lock %lld cycles  relocks after lock %u  alpha %d/256  beta %d/256  L %d  F %d at lock, "
         "%d at the end\n",
         (long long)(lock - enable), dm_bt_seq_relocks(model) - relocks, dm_bt_target_alpha(model),
         dm_bt_target_beta(model), dm_bt_target_scale(model), freq_at_lock, dm_bt_cdr_freq(model));
  printf("peak %.3f dB at %.3e per symbol (%.3f MHz)\n", peak, peak_freq, peak_freq * 107.52e3);
  int relocked = dm_bt_seq_relocks(model) != relocks;
  dm_bt_free(model);
  dm_chan_free(chan);
  return relocked;
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(int argc, char **argv) {
  settings_t s;
  parse(&s, argc, argv);
  if (!s.snr_given) s.snr_db = read_point(s.points, s.profile);
  return run(&s) ? 1 : 0;
}
