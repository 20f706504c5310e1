// =============================================================================
// run_loops.c : closed-loop acquisition of the bit-true lane model
// =============================================================================
#include <glob.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dm_bt.h"
#include "dm_lane_regs.h"
#include "dm_chan.h"
#include "dm_presets.h"

#define LANES_MAX      224
#define FREQ_STEP_MAX  3500
#define CURSOR         8
#define RESET_CYCLES   4
#define HISTORY        4096
#define HISTORY_MASK   (HISTORY - 1)
#define DELTA_RANGE    8
#define OVERRIDES_MAX  32
#define MARGIN_RESET   (-1.0)
#define LOCK_LIMIT     60000
#define BER_LIMIT      1e-3
#define SWEEP_BITS     2000000
#define SWEEP_RUNS_MAX 4096
#define HIST_BIN       5000
#define SMALL_OFFSETS  7
#define WIDE_ENTRIES   DM_LEVEL_WIDE_ENTRIES
#define DESIGN_Y_PEAK  400.0
#define DESIGN_Y_STEP  144.0

// -----------------------------------------------------------------------------
// Cold-start settings, the same on every profile
// -----------------------------------------------------------------------------
#define COLD_MARGIN    25
#define COLD_LOS_LOW   16
#define COLD_LOS_HIGH  24

// Offsets of the sweep where the phase of an unlocked lane barely turns
static const double small_ppm[SMALL_OFFSETS] = {0.0, 1.0, -1.0, 3.0, -3.0, 10.0, -10.0};

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
typedef struct {
  int         profile;
  int         states;
  double      snr_db;
  int         snr_given;
  double      point_alpha;
  double      point_beta;
  double      point_ber;
  double      ppm;
  double      phase_ui;
  unsigned    seed;
  long        cycles;
  int         adapt_owner;
  int         mlse;
  int         trace;
  double      margin;
  int         perturb_tap;
  int         perturb_delta;
  long long   stop_bits;
  long        skip;
  int         lanes;
  int         scale_limit;
  long        trace_alpha;
  const char *points;
  int         points_given;
  int         overrides;
  uint32_t    override_addr[OVERRIDES_MAX];
  uint32_t    override_value[OVERRIDES_MAX];
  int         timed;
  long        timed_cycle[OVERRIDES_MAX];
  uint32_t    timed_addr[OVERRIDES_MAX];
  uint32_t    timed_value[OVERRIDES_MAX];
  int         sweep;
  int         ends;
  int         small;
  int         part;
  int         parts;
  const char *summary;
  int         design;
  int         preset_profile;
  int         only;
  int         common_scale;
  long        event_after;
  double      event_ppm;
  double      event_jump;
  int         event_ppm_given;
} settings_t;

typedef struct {
  int64_t  lock;                    // cycles from the lane enable, -1 for none
  uint32_t relocks_before;
  uint32_t relocks_after;
  int64_t  relock;                  // first relock after the event, cycles after it
  int64_t  relock_lock;             // lock again, cycles after the event
  double   ber;
  int64_t  bits;
  int64_t  rank_cycles;             // last ranking before the lock, -1 for none
  int      order[DM_BT_PRESETS];    // order and scores of that ranking
  int      score[DM_BT_PRESETS];
  int      preset;                  // preset in use at the lock
  int      fails;                   // preset searches failed before the lock
  int64_t  fail_cost;               // longest of them
} result_t;

typedef struct {
  const char *name;
  uint32_t    addr;
} name_t;

static const name_t names[] = {
  {"CTRL", DM_CTRL},                 {"DP_CTRL", DM_DP_CTRL},
  {"LOS_THRESH", DM_LOS_THRESH},     {"LOS_TIME", DM_LOS_TIME},
  {"SLICER_CFG", DM_SLICER_CFG},     {"PRBS_CFG", DM_PRBS_CFG},
  {"CDR_CTRL", DM_CDR_CTRL},         {"CDR_GAIN", DM_CDR_GAIN},
  {"CDR_OFFSET", DM_CDR_OFFSET},     {"ADAPT_CTRL", DM_ADAPT_CTRL},
  {"ADAPT_INIT", DM_ADAPT_INIT},     {"SEQ_CTRL", DM_SEQ_CTRL},
  {"SEQ_LOCK", DM_SEQ_LOCK},         {"SEQ_FREQ", DM_SEQ_FREQ},
  {"SEQ_TIME", DM_SEQ_TIME},         {"SEQ_LIMIT", DM_SEQ_LIMIT},
  {"MLSE_CFG", DM_MLSE_CFG},         {"LEVEL_CTRL", DM_LEVEL_CTRL},
  {"LEVEL_INIT", DM_LEVEL_INIT},     {"UPDATE", DM_UPDATE},
  {"SEQ_RANK", DM_SEQ_RANK},         {"SEQ_EARLY", DM_SEQ_EARLY},
  {"PRESET_SEL", DM_PRESET_SEL},
};

static void usage(void) {
  fprintf(stderr,
          "usage: run_loops [options]\n"
          "  --profile N        channel profile 0 short, 1 long, 2 jittery (0)\n"
          "  --states 4|8       MLSE_STATES of the lane build (4)\n"
          "  --snr DB           SNR, default the profile's point in --points\n"
          "  --points FILE      SNR points (dv/tests/cases/snr_points.txt, or\n"
          "                     dv/tests/cases/snr_points_8.txt with --states 8)\n"
          "  --ppm X            clock offset (0)\n"
          "  --phase UI         start phase of the channel (0)\n"
          "  --seed N           channel seed, 0 for the profile's own (1)\n"
          "  --cycles N         cycles after the lane enable (80000)\n"
          "  --owner host|adapt shadow bank owner (adapt)\n"
          "  --mlse on|off      SEQ_CTRL.MLSE (on)\n"
          "  --start cold|design  cold-start settings, or the channel's own design (cold),\n"
          "                     with --states 8 the two-tap design at the point's alpha and beta\n"
          "  --preset-profile N design the preset on profile N instead of the channel's own,\n"
          "                     or in place of the preset list, as preset 0 without ranking\n"
          "  --only K           search preset K of the list alone, without ranking\n"
          "  --scale N          ADAPT_INIT.SCALE and SLICER_CFG.SCALE with --start design\n"
          "  --margin X|reset   SLICER_CFG.MARGIN as a fraction of the design scale (0.375),\n"
          "                     or its reset value, with --start design\n"
          "  --bits N           stop once N bits are counted after lock (0, run all cycles)\n"
          "  --skip N           count bits from N cycles after lock (0)\n"
          "  --scale-limit N    redesign the preset at scale N when the design is above it (0),\n"
          "                     not with the two-tap design\n"
          "  --at C:NAME=VALUE  register written C cycles after the lane enable\n"
          "  --alpha-every N    print alpha, scale and the running BER every N cycles\n"
          "  --perturb K,D      add D to design tap K, trace its accumulator every 256 cycles\n"
          "  --reg NAME=VALUE   register written after the defaults, NAME or hex address\n"
          "  --trace            state changes and lock-test windows\n"
          "  --sweep N          N runs at a uniform phase and offset, then the ends\n"
          "  --ends N           runs at -150 and at +150 ppm each in a sweep (10)\n"
          "  --small N          runs at each of 0, +-1, +-3 and +-10 ppm in a sweep (3)\n"
          "  --part K/N         only the runs of a sweep whose number is K modulo N\n"
          "  --summary PATTERN  figures of the sweep logs that PATTERN names, from their run lines\n"
          "  --lanes N          lane width, 224 or a reduced width as the lane tests use (224)\n"
          "  --event N          cycles after lock of a channel event (0, none)\n"
          "  --event-ppm X      clock offset from the event on\n"
          "  --event-jump UI    phase jump of the channel at the event\n");
  exit(2);
}

static uint32_t reg_address(const char *text) {
  for (size_t i = 0; i < sizeof(names) / sizeof(names[0]); i++)
    if (!strcmp(names[i].name, text)) return names[i].addr;
  char *end;
  unsigned long value = strtoul(text, &end, 16);
  if (*end || value >= DM_MAP_SIZE) {
    fprintf(stderr, "run_loops: unknown register %s\n", text);
    exit(2);
  }
  return (uint32_t)value;
}

static void parse(settings_t *s, int argc, char **argv) {
  memset(s, 0, sizeof(*s));
  s->seed = 1;
  s->states = 4;
  s->cycles = 80000;
  s->adapt_owner = 1;
  s->mlse = 1;
  s->margin = 0.375;
  s->points = "dv/tests/cases/snr_points.txt";
  s->ends = 10;
  s->small = 3;
  s->parts = 1;
  s->lanes = LANES_MAX;
  s->preset_profile = -1;
  s->only = -1;
  for (int i = 1; i < argc; i++) {
    const char *key = argv[i];
    if (!strcmp(key, "--trace")) {
      s->trace = 1;
      continue;
    }
    if (i + 1 >= argc) usage();
    const char *value = argv[++i];
    if (!strcmp(key, "--profile")) s->profile = atoi(value);
    else if (!strcmp(key, "--snr")) s->snr_db = atof(value), s->snr_given = 1;
    else if (!strcmp(key, "--states")) s->states = atoi(value);
    else if (!strcmp(key, "--points")) s->points = value, s->points_given = 1;
    else if (!strcmp(key, "--ppm")) s->ppm = atof(value);
    else if (!strcmp(key, "--phase")) s->phase_ui = atof(value);
    else if (!strcmp(key, "--seed")) s->seed = (unsigned)strtoul(value, NULL, 0);
    else if (!strcmp(key, "--cycles")) s->cycles = atol(value);
    else if (!strcmp(key, "--owner")) s->adapt_owner = !strcmp(value, "adapt");
    else if (!strcmp(key, "--mlse")) s->mlse = !strcmp(value, "on");
    else if (!strcmp(key, "--margin")) s->margin = strcmp(value, "reset") ? atof(value) : MARGIN_RESET;
    else if (!strcmp(key, "--sweep")) s->sweep = atoi(value);
    else if (!strcmp(key, "--ends")) s->ends = atoi(value);
    else if (!strcmp(key, "--small")) s->small = atoi(value);
    else if (!strcmp(key, "--summary")) s->summary = value;
    else if (!strcmp(key, "--part")) {
      if (sscanf(value, "%d/%d", &s->part, &s->parts) != 2 || s->parts < 1 || s->part < 0 ||
          s->part >= s->parts)
        usage();
    }
    else if (!strcmp(key, "--lanes")) s->lanes = atoi(value);
    else if (!strcmp(key, "--start")) s->design = !strcmp(value, "design");
    else if (!strcmp(key, "--preset-profile")) s->preset_profile = atoi(value);
    else if (!strcmp(key, "--only")) s->only = atoi(value) & (DM_BT_PRESETS - 1);
    else if (!strcmp(key, "--scale")) s->common_scale = atoi(value);
    else if (!strcmp(key, "--event")) s->event_after = atol(value);
    else if (!strcmp(key, "--event-ppm")) s->event_ppm = atof(value), s->event_ppm_given = 1;
    else if (!strcmp(key, "--event-jump")) s->event_jump = atof(value);
    else if (!strcmp(key, "--bits")) s->stop_bits = atoll(value);
    else if (!strcmp(key, "--skip")) s->skip = atol(value);
    else if (!strcmp(key, "--scale-limit")) s->scale_limit = atoi(value);
    else if (!strcmp(key, "--alpha-every")) s->trace_alpha = atol(value);
    else if (!strcmp(key, "--at")) {
      char name[64];
      long at;
      int used = 0;
      if (sscanf(value, "%ld:%n", &at, &used) != 1 || !used || s->timed == OVERRIDES_MAX) usage();
      const char *equals = strchr(value + used, '=');
      if (!equals || equals - value - used >= (long)sizeof(name)) usage();
      memcpy(name, value + used, (size_t)(equals - value - used));
      name[equals - value - used] = 0;
      s->timed_cycle[s->timed] = at;
      s->timed_addr[s->timed] = reg_address(name);
      s->timed_value[s->timed] = (uint32_t)strtoul(equals + 1, NULL, 0);
      s->timed++;
    }
    else if (!strcmp(key, "--perturb")) {
      if (sscanf(value, "%d,%d", &s->perturb_tap, &s->perturb_delta) != 2) usage();
      s->perturb_tap &= DM_BT_TAPS - 1;
    }
    else if (!strcmp(key, "--reg")) {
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
  if (s->lanes < 32 || s->lanes > LANES_MAX || s->lanes % 32) usage();
  if (s->states != 4 && s->states != 8) usage();
  if (s->states == 8 && !s->points_given) s->points = "dv/tests/cases/snr_points_8.txt";
  if (s->states == 8 && s->design && s->scale_limit > 0) usage();
}

// A four-state row gives snr_db, alpha and ber, an eight-state row snr_db,
// alpha, beta and ber
static void read_point(settings_t *s) {
  FILE *file = fopen(s->points, "r");
  char line[512], name[64];
  int number;
  double snr_db, alpha, third, fourth;
  if (!file) {
    fprintf(stderr, "run_loops: cannot open %s\n", s->points);
    exit(1);
  }
  while (fgets(line, sizeof(line), file)) {
    if (line[0] == '#') continue;
    int fields = sscanf(line, "%d %63s %lf %lf %lf %lf", &number, name, &snr_db, &alpha, &third,
                        &fourth);
    if (fields < 3 || number != s->profile) continue;
    if (s->states == 8 && fields < 6) break;
    fclose(file);
    if (!s->snr_given) s->snr_db = snr_db;
    s->point_alpha = fields >= 4 ? alpha : 0.0;
    s->point_beta = s->states == 8 ? third : 0.0;
    s->point_ber = s->states == 8 ? fourth : (fields >= 5 ? third : 0.0);
    return;
  }
  fclose(file);
  fprintf(stderr, "run_loops: no %s point for profile %d in %s\n",
          s->states == 8 ? "eight-state" : "SNR", s->profile, s->points);
  exit(1);
}

// -----------------------------------------------------------------------------
// Two-tap design
// -----------------------------------------------------------------------------
// MMSE design for 1 + alpha D + beta D^2 with its 64-entry table, as
// dm_float_design2 makes it, in the integer form of dm_chan_design_target.
// The main tap is 256 unless another tap would pass 500, the table peak 400
// or the largest step between adjacent current symbols 144.
static double lev(int symbol) { return 2.0 * symbol - 3.0; }

typedef struct {
  int coef[DM_CHAN_TAPS];
  int scale;
  int entry[WIDE_ENTRIES];
} two_tap_t;

static int design_two_tap(const dm_chan_t *c, double alpha, double beta, two_tap_t *design) {
  int *coef = design->coef, *entry = design->entry;
  double real[DM_CHAN_TAPS], quantized[DM_CHAN_TAPS], table[WIDE_ENTRIES], real_scale;
  if (dm_chan_design_target2_real(c, CURSOR, alpha, beta, real, &real_scale)) return -1;
  if (dm_chan_design_levels64(c, CURSOR, real, table)) return -1;

  double largest = 0.0, peak = 0.0, step = 0.0;
  for (int k = 0; k < DM_CHAN_TAPS; k++) largest = fmax(largest, fabs(real[k]));
  for (int i = 0; i < WIDE_ENTRIES; i++) peak = fmax(peak, fabs(table[i]));
  for (int i = 16; i < WIDE_ENTRIES; i++) step = fmax(step, fabs(table[i] - table[i - 16]));
  double factor = 256.0;
  if (largest * factor > 500.0) factor = 500.0 / largest;
  if (peak * factor / 64.0 > DESIGN_Y_PEAK) factor *= DESIGN_Y_PEAK / (peak * factor / 64.0);
  if (step * factor / 64.0 > DESIGN_Y_STEP) factor *= DESIGN_Y_STEP / (step * factor / 64.0);

  for (int k = 0; k < DM_CHAN_TAPS; k++) {
    double v = floor(real[k] * factor + 0.5);
    coef[k] = (int)fmin(511.0, fmax(-512.0, v));
    quantized[k] = coef[k] / 64.0;
  }
  if (dm_chan_design_levels64(c, CURSOR, quantized, table)) return -1;

  // L is the part of the table linear in the current symbol, since the
  // terms of the two earlier symbols sum to 0 over the table
  double linear = 0.0;
  for (int i = 0; i < WIDE_ENTRIES; i++) linear += table[i] * lev(i >> 4);
  design->scale = (int)floor(linear / (16.0 * 20.0) + 0.5);
  for (int i = 0; i < WIDE_ENTRIES; i++)
    entry[i] = (int)fmin(32767.0, fmax(-32768.0, floor(64.0 * table[i] + 0.5)));
  return 0;
}

// -----------------------------------------------------------------------------
// Host writes, one per cycle
// -----------------------------------------------------------------------------
typedef struct {
  uint32_t addr;
  uint32_t value;
} write_t;

static write_t writes[256];
static int     write_count;

static void queue(uint32_t addr, uint32_t value) {
  writes[write_count].addr = addr;
  writes[write_count].value = value;
  write_count++;
}

// Target of the two-tap design in the ALPHA and BETA fields, 256 is 1.0
static uint32_t target_code(double value) {
  return (uint32_t)(int)floor(256.0 * value + 0.5) & 0xFFu;
}

// The slicer cannot acquire on a partial-response set, because the early-tap
// lock test has no alpha or beta term. The two-tap design therefore goes to
// the shadow bank, which the sequencer commits at MLSE enable under host
// ownership, and preset 0 keeps the full-response design.
static void program(const settings_t *s, const int *coef, int scale, const two_tap_t *two_tap) {
  write_count = 0;
  double mean = 2.0 * dm_chan_profile_lsb_per_level(s->profile);
  int los_low = (int)(mean / 4.0), los_high = (int)(mean / 2.0);
  uint32_t margin = s->margin == MARGIN_RESET
                        ? (DM_SLICER_CFG_RESET & DM_SLICER_CFG_MARGIN_MASK) >> DM_SLICER_CFG_MARGIN_LSB
                        : (uint32_t)(s->margin * scale + 0.5);
  if (!s->design) {
    los_low = COLD_LOS_LOW;
    los_high = COLD_LOS_HIGH;
    margin = COLD_MARGIN;
  }
  uint32_t ctrl = DM_CTRL_OUT_EN | DM_CTRL_PRBS_EN | (s->adapt_owner ? DM_CTRL_COEF_OWNER : 0);
  int cursor = CURSOR;

  // A designed preset replaces the list as preset 0 without ranking. The cold
  // start leaves the list at its reset values, and a host owner commits
  // preset 0 of the list from the shadow bank.
  if (s->design || s->preset_profile >= 0) {
    for (int k = 0; k < DM_BT_TAPS; k++) queue(DM_STAGING_COEF(k), (uint32_t)coef[k] & DM_COEF_MASK);
    queue(DM_STAGING_CURSOR, CURSOR);
    queue(DM_COEF_CMD, DM_COEF_CMD_PUBLISH);
    queue(DM_SEQ_RANK, DM_SEQ_RANK_RESET & ~DM_SEQ_RANK_COUNT_MASK);
  } else {
    int only = s->only < 0 ? 0 : s->only;
    coef = dm_preset_reset[only];
    cursor = dm_preset_reset[only][DM_BT_TAPS];
    if (s->only >= 0) {
      for (int k = 0; k < DM_BT_TAPS; k++) queue(DM_STAGING_COEF(k), (uint32_t)coef[k] & DM_COEF_MASK);
      queue(DM_STAGING_CURSOR, (uint32_t)cursor);
      queue(DM_COEF_CMD, DM_COEF_CMD_PUBLISH);
      queue(DM_SEQ_RANK, DM_SEQ_RANK_RESET & ~DM_SEQ_RANK_COUNT_MASK);
    }
  }
  if (!s->adapt_owner) {
    const int *shadow = two_tap ? two_tap->coef : coef;
    for (int k = 0; k < DM_BT_TAPS; k++) queue(DM_SHADOW_COEF(k), (uint32_t)shadow[k] & DM_COEF_MASK);
    queue(DM_SHADOW_CURSOR, (uint32_t)cursor);
  }

  // two-tap target, scale and table
  if (two_tap) {
    uint32_t target = (uint32_t)two_tap->scale | target_code(s->point_alpha) << DM_ADAPT_ALPHA_LSB |
                      target_code(s->point_beta) << DM_ADAPT_BETA_LSB;
    for (int i = 0; i < WIDE_ENTRIES; i++)
      queue(DM_LEVEL_WIDE(i), (uint32_t)two_tap->entry[i] & DM_LEVEL_TABLE_MASK);
    queue(DM_LEVEL_INIT, target);
    queue(DM_ADAPT_INIT, target);
    queue(DM_SLICER_CFG, (uint32_t)scale | margin << DM_SLICER_CFG_MARGIN_LSB);
  } else if (s->design) {
    queue(DM_ADAPT_INIT, (uint32_t)scale);
    queue(DM_SLICER_CFG, (uint32_t)scale | margin << DM_SLICER_CFG_MARGIN_LSB);
  } else {
    queue(DM_SLICER_CFG, (DM_SLICER_CFG_RESET & ~DM_SLICER_CFG_MARGIN_MASK) |
                             margin << DM_SLICER_CFG_MARGIN_LSB);
  }
  queue(DM_DP_CTRL, DM_DP_CTRL_THR_DERIVED);
  queue(DM_UPDATE, DM_UPDATE_APPLY);
  queue(DM_LOS_THRESH, (uint32_t)los_low | (uint32_t)los_high << DM_LOS_THRESH_HIGH_LSB);
  queue(DM_CTRL, ctrl);
  queue(DM_SEQ_CTRL, DM_SEQ_CTRL_AUTO | (s->mlse ? DM_SEQ_CTRL_MLSE : 0u) |
                        (s->design ? 0u : DM_SEQ_CTRL_TRACK));

  // At a reduced width the lane tests keep the search grid at 30 ppm per bin
  // and lower every gain shift by log2 of the width ratio
  if (s->lanes != LANES_MAX) {
    int shift = (int)floor(log2((double)LANES_MAX / s->lanes) + 0.5);
    uint32_t step = (uint32_t)((FREQ_STEP_MAX * s->lanes + LANES_MAX / 2) / LANES_MAX);
    queue(DM_SEQ_FREQ, step | (DM_SEQ_FREQ_RESET & ~0xFFFFu));
    uint32_t gain = (uint32_t)(2 - shift < 0 ? 0 : 2 - shift) | (uint32_t)(9 - shift) << 8 |
                    (uint32_t)(5 - shift) << 16 | (uint32_t)(13 - shift) << 24;
    queue(DM_CDR_GAIN, gain);
  }
  for (int i = 0; i < s->overrides; i++) queue(s->override_addr[i], s->override_value[i]);
  queue(DM_UPDATE, DM_UPDATE_APPLY);
  queue(DM_CTRL, ctrl | DM_CTRL_LANE_EN);
}

// -----------------------------------------------------------------------------
// Run
// -----------------------------------------------------------------------------
static const char *state_names[] = {"disabled", "wait", "search", "phase", "train", "mlse",
                                    "locked", "rank"};

// One run from the lane enable. In a sweep a run ends once the lock limit has
// passed without a lock, or once the bits after lock are counted.
static int run_once(settings_t s, result_t *result, int quiet) {
  dm_chan_t *chan = dm_chan_create(s.profile, s.seed, s.lanes);
  dm_bt_t *model = dm_bt_create(s.lanes);
  if (!chan || !model) {
    fprintf(stderr, "run_loops: cannot open the channel or the model\n");
    return -1;
  }
  dm_bt_set_states(model, s.states);
  dm_chan_set_snr_db(chan, s.snr_db);
  dm_chan_set_ppm(chan, s.ppm);
  dm_chan_set_phase_offset(chan, s.phase_ui);

  int coef[DM_CHAN_TAPS], scale = 0;
  two_tap_t two_tap;
  int wide = s.design && s.states == 8;
  dm_chan_t *design = s.preset_profile >= 0 ? dm_chan_create(s.preset_profile, s.seed, s.lanes) : chan;
  if (!design || dm_chan_design_ffe(design, CURSOR, coef, &scale) ||
      (wide && design_two_tap(design, s.point_alpha, s.point_beta, &two_tap))) {
    fprintf(stderr, "run_loops: FFE design failed\n");
    return -1;
  }
  if (s.scale_limit > 0 && scale > s.scale_limit) {
    if (dm_chan_design_ffe_scaled(design, CURSOR, s.scale_limit, coef) < 0) {
      fprintf(stderr, "run_loops: FFE design at the scale limit failed\n");
      return 1;
    }
    scale = s.scale_limit;
  }
  if (design != chan) dm_chan_free(design);
  if (s.common_scale > 0) scale = s.common_scale;

  int design_tap = coef[s.perturb_tap];
  coef[s.perturb_tap] += s.perturb_delta;
  program(&s, coef, scale, wide ? &two_tap : NULL);

  static int64_t chan_vector[HISTORY];
  static int64_t symbol_offset[HISTORY];
  int8_t samples[LANES_MAX];
  uint32_t tdata[DM_BT_TDATA_WORDS];
  int64_t enable_cycle = -1, lock_cycle = -1, end_cycle = -1;
  int64_t bits = 0, errors = 0, unaligned = 0;
  int delta = 0, aligned = 0, last_state = -1, next_write = 0, last_code = 0;
  int64_t drift = 0;
  uint32_t relocks_at_lock = 0;
  int64_t worst_count = 0, worst_drift = 0;
  long window_count = 0;
  int64_t event_cycle = -1;
  int64_t rank_start = -1, preset_start = -1;
  int last_bin = 0;
  memset(result, 0, sizeof(*result));
  result->relock = -1;
  result->relock_lock = -1;
  result->rank_cycles = -1;
  result->preset = -1;
  result->fails = 0;
  result->fail_cost = 0;

  for (int64_t cycle = 0; end_cycle < 0 || cycle < end_cycle; cycle++) {
    int reset = cycle < RESET_CYCLES;
    dm_bt_begin(model, !reset, !reset);

    // host
    if (!reset && next_write < write_count) {
      uint32_t prdata, mask;
      int err, known;
      dm_bt_apb(model, 1, writes[next_write].addr, writes[next_write].value, 0xF, &prdata, &mask,
                &err, &known);
      if (err) fprintf(stderr, "run_loops: write to 0x%03x refused\n", writes[next_write].addr);
      if (++next_write == write_count) {
        enable_cycle = cycle;
        end_cycle = cycle + s.cycles;
      }
    }

    // timed writes once the programming is done
    for (int i = 0; i < s.timed; i++) {
      if (enable_cycle < 0 || cycle != enable_cycle + s.timed_cycle[i]) continue;
      uint32_t prdata, mask;
      int err, known;
      dm_bt_apb(model, 1, s.timed_addr[i], s.timed_value[i], 0xF, &prdata, &mask, &err, &known);
      if (err) fprintf(stderr, "run_loops: write to 0x%03x refused\n", s.timed_addr[i]);
    }

    // channel at the lane's phase code
    chan_vector[cycle & HISTORY_MASK] = dm_chan_vector_count(chan);
    symbol_offset[cycle & HISTORY_MASK] = dm_chan_symbol_offset(chan);
    int code = dm_bt_pi_code(model);
    if (lock_cycle >= 0) drift += ((code - last_code + 64) & 127) - 64;
    last_code = code;
    dm_chan_step(chan, code, NULL, samples);
    dm_bt_sample(model, samples);

    // sequencer trace
    int state = dm_bt_seq_state(model);
    if (state == 6 && lock_cycle < 0 && enable_cycle >= 0) {
      lock_cycle = cycle;
      relocks_at_lock = dm_bt_seq_relocks(model);
      result->preset = dm_bt_seq_last(model);
    }

    // Ranking, then the search of each preset in its order. A search that
    // returns to bin 0 or relocks has failed its preset.
    if (lock_cycle < 0 && state == 7 && last_state != 7) rank_start = cycle;
    if (lock_cycle < 0 && state != 7 && last_state == 7) {
      result->rank_cycles = cycle - rank_start;
      for (int i = 0; i < DM_BT_PRESETS; i++) {
        result->order[i] = dm_bt_seq_order(model, i);
        result->score[i] = dm_bt_seq_score(model, i);
      }
    }
    if (lock_cycle < 0 && state == 2 && last_state != 2) preset_start = cycle;
    int search_failed = last_state == 2 && ((state == 2 && dm_bt_seq_bin(model) == 0 && last_bin != 0) ||
                                            (state == 1 && dm_bt_seq_cause(model) == DM_CAUSE_SEARCH));
    if (lock_cycle < 0 && search_failed) {
      result->fails++;
      if (cycle - preset_start > result->fail_cost) result->fail_cost = cycle - preset_start;
      preset_start = cycle;
    }
    last_bin = dm_bt_seq_bin(model);
    if (s.sweep && lock_cycle < 0 && enable_cycle >= 0 && cycle - enable_cycle >= LOCK_LIMIT)
      end_cycle = cycle + 1;

    // channel event after lock, then the first relock and the lock after it
    if (s.event_after && lock_cycle >= 0 && event_cycle < 0 && cycle == lock_cycle + s.event_after) {
      event_cycle = cycle;
      if (s.event_ppm_given) dm_chan_set_ppm(chan, s.event_ppm);
      dm_chan_set_phase_offset(chan, s.phase_ui + s.event_jump);
      aligned = 0;
      bits = errors = 0;
      if (!quiet) printf("cycle %7lld  event: ppm %+.1f, phase jump %.3f UI\n",
                         (long long)(cycle - enable_cycle), s.event_ppm_given ? s.event_ppm : s.ppm,
                         s.event_jump);
    }
    if (event_cycle >= 0 && result->relock < 0 && dm_bt_seq_relocks(model) != relocks_at_lock)
      result->relock = cycle - event_cycle;
    if (result->relock >= 0 && result->relock_lock < 0 && state == 6)
      result->relock_lock = cycle - event_cycle;
    if (s.trace && (state != last_state || search_failed))
      printf("cycle %7lld  %-8s bin %d cause %d preset %d  F %6d  PH %6d  L %3d alpha %3d  "
             "beta %4d  updates %u\n",
             (long long)(cycle - (enable_cycle < 0 ? 0 : enable_cycle)), state_names[state & 7],
             dm_bt_seq_bin(model), dm_bt_seq_cause(model), dm_bt_seq_preset(model),
             dm_bt_cdr_freq(model), dm_bt_cdr_phase(model), dm_bt_target_scale(model),
             dm_bt_target_alpha(model), dm_bt_target_beta(model), dm_bt_adapt_updates(model));
    last_state = state;
    if (lock_cycle >= 0 && state == 6) {
      int64_t last_count = dm_bt_seq_window_count(model);
      int64_t last_drift = llabs(dm_bt_seq_window_drift(model));
      if (last_count > worst_count) worst_count = last_count;
      if (last_drift > worst_drift) worst_drift = last_drift;
    }
    if (s.perturb_delta && enable_cycle >= 0 && ((cycle - enable_cycle) & 255) == 0)
      printf("tap %d cycle %7lld  %-8s %.3f  design %d\n", s.perturb_tap,
             (long long)(cycle - enable_cycle), state_names[state & 7],
             dm_bt_adapt_acc(model, s.perturb_tap) / 65536.0, design_tap);
    if (s.trace && state >= 2) {
      window_count += dm_bt_seq_lock_count(model);
      if ((cycle & 4095) == 4095) {
        printf("cycle %7lld  %-8s lock-test count %ld over the last 4096 cycles, F %d PH %d, "
               "%lld bit errors since lock\n",
               (long long)(cycle - enable_cycle), state_names[state & 7], window_count,
               dm_bt_cdr_freq(model), dm_bt_cdr_phase(model), (long long)errors);
        window_count = 0;
      }
    }

    // decoded beats written while locked, against the transmitted bits
    int64_t vector;
    int status;
    if (dm_bt_port(model, &vector, &status, tdata, NULL) && (status & DM_BT_BEAT_LOCK) &&
        cycle - vector < HISTORY) {
      int64_t first = chan_vector[vector & HISTORY_MASK] * s.lanes + symbol_offset[vector & HISTORY_MASK];
      if (!aligned) {
        int best = 1 << 30;
        for (int d = -DELTA_RANGE; d <= DELTA_RANGE; d++) {
          int count = 0;
          for (int p = 0; p < s.lanes && count < best; p++) {
            int sent = dm_chan_tx_bits(chan, first + d + p);
            int seen = (int)(tdata[(2 * p) >> 5] >> ((2 * p) & 31) & 3);
            count += sent < 0 ? 2 : __builtin_popcount((unsigned)(sent ^ seen));
          }
          if (count < best) best = count, delta = d;
        }
        aligned = best <= 2 * s.lanes / 16;
        if (!aligned) unaligned++;
      }
      if (aligned && cycle >= lock_cycle + s.skip) {
        for (int p = 0; p < s.lanes; p++) {
          int sent = dm_chan_tx_bits(chan, first + delta + p);
          int seen = (int)(tdata[(2 * p) >> 5] >> ((2 * p) & 31) & 3);
          errors += sent < 0 ? 2 : __builtin_popcount((unsigned)(sent ^ seen));
        }
        bits += 2 * s.lanes;
        if (s.stop_bits && bits >= s.stop_bits && end_cycle > cycle + 1) end_cycle = cycle + 1;
      }
    }
    if (s.trace_alpha && enable_cycle >= 0 && (cycle - enable_cycle) % s.trace_alpha == 0)
      printf("cycle %7lld  %-8s alpha %3d  beta %4d  L %3d  BER %.3e over %lld bits\n",
             (long long)(cycle - enable_cycle), state_names[state & 7], dm_bt_target_alpha(model),
             dm_bt_target_beta(model), dm_bt_target_scale(model),
             bits ? (double)errors / (double)bits : 0.0, (long long)bits);
    dm_bt_end(model, 1);
  }

  double ber = bits ? (double)errors / (double)bits : 1.0;
  result->lock = lock_cycle >= 0 ? lock_cycle - enable_cycle : -1;
  result->relocks_before = lock_cycle >= 0 ? relocks_at_lock : dm_bt_seq_relocks(model);
  result->relocks_after = lock_cycle >= 0 ? dm_bt_seq_relocks(model) - relocks_at_lock : 0;
  result->ber = ber;
  result->bits = bits;
  if (quiet) {
    dm_bt_free(model);
    dm_chan_free(chan);
    return 0;
  }

  printf("profile %d %s  states %d  SNR %.2f dB  ppm %+.1f  phase %.3f UI  seed %u  owner %s  "
         "mlse %s  margin %.3f\n",
         s.profile, dm_chan_profile_name(s.profile), s.states, s.snr_db, s.ppm, s.phase_ui, s.seed,
         s.adapt_owner ? "adapt" : "host", s.mlse ? "on" : "off", s.margin);
  printf("design scale %d  final state %s  relocks %u  cause %d  F %d  PH %d  L %d  alpha %d  "
         "beta %d  updates %u\n",
         scale, state_names[dm_bt_seq_state(model) & 7], dm_bt_seq_relocks(model),
         dm_bt_seq_cause(model), dm_bt_cdr_freq(model), dm_bt_cdr_phase(model),
         dm_bt_target_scale(model), dm_bt_target_alpha(model), dm_bt_target_beta(model),
         dm_bt_adapt_updates(model));
  if (wide) {
    int low = two_tap.entry[0], high = two_tap.entry[0];
    for (int i = 1; i < WIDE_ENTRIES; i++) {
      if (two_tap.entry[i] < low) low = two_tap.entry[i];
      if (two_tap.entry[i] > high) high = two_tap.entry[i];
    }
    printf("two-tap design alpha %d/256 beta %d/256  scale %d  main tap %d  table %.2f to %.2f\n",
           (int)floor(256.0 * s.point_alpha + 0.5), (int)floor(256.0 * s.point_beta + 0.5),
           two_tap.scale, two_tap.coef[CURSOR], low / 64.0, high / 64.0);
  }
  if (result->rank_cycles >= 0)
    printf("ranking %lld cycles  order %d %d %d %d  scores %d %d %d %d\n",
           (long long)result->rank_cycles, result->order[0], result->order[1], result->order[2],
           result->order[3], result->score[0], result->score[1], result->score[2], result->score[3]);
  printf("preset searches failed %d, longest %lld cycles\n", result->fails,
         (long long)result->fail_cost);
  if (lock_cycle >= 0) {
    printf("lock cycle %lld with preset %d  relocks after lock %u\n",
           (long long)(lock_cycle - enable_cycle), result->preset,
           dm_bt_seq_relocks(model) - relocks_at_lock);
    if (event_cycle >= 0)
      printf("after the event: first relock %lld cycles, locked again %lld cycles\n",
             (long long)result->relock, (long long)result->relock_lock);
    printf("windows in locked: largest count %lld, largest |D| %.2f codes\n",
           (long long)worst_count, worst_drift / 4096.0);
    printf("pi_code moved %.3f codes per cycle after lock, the clock offset needs %.3f\n",
           (double)drift / (double)(end_cycle - lock_cycle), -s.ppm * 1e-6 * s.lanes * DM_CHAN_PI_STEPS);
  } else {
    printf("lock cycle none\n");
  }
  printf("BER %.3e  (%lld errors in %lld bits after lock, symbol delta %d, %lld beats unaligned)\n",
         ber, (long long)errors, (long long)bits, delta, (long long)unaligned);
  if (s.point_ber > 0.0 && !s.snr_given)
    printf("model at its point: alpha %.4f beta %+.4f BER %.3e, ratio %.2f\n", s.point_alpha,
           s.point_beta, s.point_ber, ber / s.point_ber);

  dm_bt_free(model);
  dm_chan_free(chan);
  return 0;
}

// -----------------------------------------------------------------------------
// Sweep
// -----------------------------------------------------------------------------
static uint64_t draw_state;

static double draw_uniform(void) {
  draw_state ^= draw_state << 13;
  draw_state ^= draw_state >> 7;
  draw_state ^= draw_state << 17;
  return (double)(draw_state >> 11) / 9007199254740992.0;
}

static int compare_int64(const void *a, const void *b) {
  int64_t x = *(const int64_t *)a, y = *(const int64_t *)b;
  return x < y ? -1 : (x > y ? 1 : 0);
}

// One run of a sweep as its log line gives it
typedef struct {
  int      run;
  unsigned seed;
  double   phase;
  double   ppm;
  int64_t  lock;
  double   ber;
  int      miss;
  int64_t  rank;
  int64_t  fail_cost;
  int      first_fail;
} record_t;

static record_t records[SWEEP_RUNS_MAX];

// A run misses when it does not lock within the limit, relocks after the
// lock or ends with a BER after lock at or above the limit. A run without a
// lock counts as a lock time above every bin. R is the longest ranking and E
// the longest search of a preset that failed.
static int report(int profile, int total) {
  static int64_t lock_sorted[SWEEP_RUNS_MAX];
  int hist[LOCK_LIMIT / HIST_BIN + 1] = {0};
  int missed = 0, first_fails = 0;
  const record_t *worst = NULL, *worst_ber = NULL;
  int64_t rank_max = 0, fail_max = 0;
  if (total == 0) return 2;

  for (int i = 0; i < total; i++) {
    const record_t *r = &records[i];
    int64_t lock = r->lock < 0 ? LOCK_LIMIT + 1 : r->lock;
    lock_sorted[i] = lock;
    hist[lock > LOCK_LIMIT ? LOCK_LIMIT / HIST_BIN : lock / HIST_BIN]++;
    missed += r->miss;
    first_fails += r->first_fail;
    if (!worst || lock > (worst->lock < 0 ? LOCK_LIMIT + 1 : worst->lock)) worst = r;
    if (!worst_ber || r->ber > worst_ber->ber) worst_ber = r;
    if (r->rank > rank_max) rank_max = r->rank;
    if (r->fail_cost > fail_max) fail_max = r->fail_cost;
  }
  qsort(lock_sorted, (size_t)total, sizeof(lock_sorted[0]), compare_int64);
  int64_t p50 = lock_sorted[total / 2];
  int64_t p90 = lock_sorted[(total * 9) / 10];
  int64_t p99 = lock_sorted[(total * 99) / 100 < total ? (total * 99) / 100 : total - 1];

  // rows for the make target
  printf("table %-8s %5d %6d %8lld %8lld %8lld %8lld  %4u %.3f %+6.1f  %.2e  %5lld %5lld %4d\n",
         dm_chan_profile_name(profile), total, missed, (long long)p50, (long long)p90,
         (long long)p99, (long long)(worst->lock < 0 ? LOCK_LIMIT + 1 : worst->lock), worst->seed,
         worst->phase, worst->ppm, worst_ber->ber, (long long)rank_max, (long long)fail_max,
         first_fails);
  printf("hist  %-8s", dm_chan_profile_name(profile));
  for (int b = 0; b <= LOCK_LIMIT / HIST_BIN; b++) printf(" %5d", hist[b]);
  printf("\n");
  printf("worst lock run %d, worst BER run %d (seed %u, phase %.3f, ppm %+.1f)\n", worst->run,
         worst_ber->run, worst_ber->seed, worst_ber->phase, worst_ber->ppm);
  return missed ? 1 : 0;
}

static int sweep(settings_t base) {
  int total = base.sweep + 2 * base.ends + SMALL_OFFSETS * base.small;
  if (total > SWEEP_RUNS_MAX) total = SWEEP_RUNS_MAX;
  int count = 0, missed = 0;

  draw_state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)base.seed << 20) ^ (uint64_t)base.profile;
  base.cycles = LOCK_LIMIT + 40000;
  base.stop_bits = SWEEP_BITS;

  for (int run = 0; run < total; run++) {
    settings_t s = base;
    s.seed = base.seed + (unsigned)run;
    s.phase_ui = draw_uniform();
    int extra = run - base.sweep;
    if (run < base.sweep) s.ppm = -150.0 + 300.0 * draw_uniform();
    else if (extra < 2 * base.ends) s.ppm = extra < base.ends ? -150.0 : 150.0;
    else s.ppm = small_ppm[(extra - 2 * base.ends) % SMALL_OFFSETS];
    s.ppm = floor(s.ppm * 10.0 + 0.5) / 10.0;
    s.phase_ui = floor(s.phase_ui * 1000.0 + 0.5) / 1000.0;
    if (run % base.parts != base.part) continue;

    result_t r;
    if (run_once(s, &r, 1)) return 2;
    int miss = r.lock < 0 || r.lock > LOCK_LIMIT || r.relocks_after || r.ber >= BER_LIMIT;
    int first_fail = r.preset >= 0 && r.rank_cycles >= 0 && r.preset != r.order[0];
    records[count++] = (record_t){run, s.seed, s.phase_ui, s.ppm, r.lock, r.ber, miss,
                                  r.rank_cycles, r.fail_cost, first_fail};
    missed += miss;
    printf("run %3d  seed %4u  phase %.3f  ppm %+6.1f  lock %6lld  relocks %u/%u  BER %.2e  "
           "R %5lld  order %d%d%d%d  scores %5d %5d %5d %5d  preset %2d  fails %d  E %5lld  %s%s\n",
           run, s.seed, s.phase_ui, s.ppm, (long long)r.lock, r.relocks_before, r.relocks_after,
           r.ber, (long long)r.rank_cycles, r.order[0], r.order[1], r.order[2], r.order[3],
           r.score[0], r.score[1], r.score[2], r.score[3], r.preset, r.fails,
           (long long)r.fail_cost, miss ? "MISS" : "ok", first_fail ? "  first-ranked failed" : "");
    fflush(stdout);
  }
  if (base.parts > 1) return missed ? 1 : 0;
  return report(base.profile, count);
}

// Figures of a sweep run in parts, from the run lines of their logs
static int summary(const settings_t *s) {
  glob_t found;
  int count = 0;
  if (glob(s->summary, 0, NULL, &found)) {
    fprintf(stderr, "run_loops: no log matches %s\n", s->summary);
    return 2;
  }
  for (size_t f = 0; f < found.gl_pathc; f++) {
    FILE *file = fopen(found.gl_pathv[f], "r");
    char line[512];
    if (!file) continue;
    while (fgets(line, sizeof(line), file) && count < SWEEP_RUNS_MAX) {
      record_t *r = &records[count];
      unsigned before, after;
      long long lock, rank, cost;
      char verdict[16];
      if (sscanf(line, "run %d seed %u phase %lf ppm %lf lock %lld relocks %u/%u BER %lf R %lld "
                       "order %*s scores %*d %*d %*d %*d preset %*d fails %*d E %lld %15s",
                 &r->run, &r->seed, &r->phase, &r->ppm, &lock, &before, &after, &r->ber, &rank,
                 &cost, verdict) != 11)
        continue;
      r->lock = lock;
      r->rank = rank;
      r->fail_cost = cost;
      r->miss = !strcmp(verdict, "MISS");
      r->first_fail = strstr(line, "first-ranked failed") != NULL;
      count++;
    }
    fclose(file);
  }
  globfree(&found);
  return report(s->profile, count);
}

int main(int argc, char **argv) {
  settings_t s;
  parse(&s, argc, argv);
  if (!s.snr_given || s.states == 8) read_point(&s);
  if (s.summary) return summary(&s);
  if (s.sweep) return sweep(s);
  result_t r;
  return run_once(s, &r, 0) ? 1 : 0;
}
