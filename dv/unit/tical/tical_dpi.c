// =============================================================================
// tical_dpi.c : calibration unit stimulus, channel and comparison
// =============================================================================
#include "svdpi.h"

#include "dm_chan.h"
#include "tical_model.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define SLICES          TM_SLICES
#define RESET_CYCLES    6
#define OFFSET_SPREAD   3.0     // LSB
#define GAIN_SPREAD     0.04
#define SKEW_SPREAD     0.02    // UI
#define TRIM_UNIT       1024.0

// Acquisition with one-code steps, then tracking with smaller ones
#define STEP_ACQUIRE    4

// Limit cases, one slice far from the rest
#define BULK_GAIN_HIGH  600
#define BULK_GAIN_LOW   400
#define BULK_TRIM       20
#define SAT_COUNT_NEVER 0xFFFF
#define SAT_COUNT_RESET 256
#define SAT_LEVEL_RESET 120
#define SAT_LEVEL_NONE  255     // no corrected sample reaches it, so only rail codes hit
#define INGRESS_CYCLES  4       // raw vector driven in call k is at the unit input in call k + 4

// One raw vector in this many is driven invalid in the manual stage
#define GAP_PERIOD      29

typedef struct {
  int    profile;
  int    decided;
  int    win_log2;
  int    acquire;           // periods
  int    track;
  int    track_step;
  double offset_limit;      // LSB at the corrected sample
  double gain_limit;        // relative to the mean slice
  double skew_limit;        // 1/1024 UI against the mean slice
} round_t;

// The long channel closes the eye at the ADC, so its decisions are not used
static const round_t ROUNDS[] = {
    {DM_CHAN_SHORT, 1, 12, 30, 40, 1, 1.0, 0.010, 4.0},
    {DM_CHAN_JITTERY, 1, 12, 30, 40, 1, 1.0, 0.010, 4.0},
    {DM_CHAN_LONG, 0, 15, 16, 24, 2, 1.0, 0.010, 10.0},
};
#define ROUNDS_COUNT ((int)(sizeof(ROUNDS) / sizeof(ROUNDS[0])))

enum {
  STAGE_START,
  STAGE_ACQUIRE,
  STAGE_TRACK,
  STAGE_LONG_RUN,
  STAGE_SATURATE,
  STAGE_RELEASE,
  STAGE_LOS,
  STAGE_LOS_RETURN,
  STAGE_MANUAL,
  STAGE_FREEZE,
  STAGE_DISABLE,
  STAGE_RESET_MID,
  STAGE_FLOOR,
  STAGE_CEILING,
  STAGE_RANDOM,
  STAGE_DONE
};

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
static tm_t       model;
static tm_in_t    drive;
static dm_chan_t *chan;
static int        lanes;
static uint64_t   rng;
static int64_t    cycle;
static int        known;          // the model state is defined
static int        previous_enable;
static uint32_t   rail_ring[INGRESS_CYCLES];  // rail codes of positions 0 to 31 on the way
static char       message[512];

static int        round_index;
static int        stage;
static int        stage_periods;
static int        stage_cycles;
static int        reset_left;
static int        failures;
static int        reset_done;

static double     slice_offset[SLICES];
static double     slice_gain[SLICES];
static double     slice_skew[SLICES];

// Saturation and held values
static int        held_slice;
static int        held_offset;
static int        held_gain;
static int        held_trim[3];
static uint32_t   held_updates;
static int        outlier_slice;

// Long run
static double     long_gain_start;
static double     long_trim_start;
static int        long_worst_gain;
static int        long_worst_trim;

// Coverage
static long       cover_commits;
static long       cover_updates;
static long       cover_saturated;
static long       cover_manual;

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------
static uint64_t next_u64(void) {
  rng ^= rng << 13;
  rng ^= rng >> 7;
  rng ^= rng << 17;
  return rng;
}

static int below(int n) { return (int)(next_u64() % (uint64_t)n); }
static int between(int low, int high) { return low + below(high - low + 1); }
static double uniform(double spread) { return ((double)below(1 << 20) / (1 << 20) * 2.0 - 1.0) * spread; }

static uint32_t get_bits(const svBitVecVal *v, int lo, int width) {
  uint64_t x = v[lo >> 5];
  if ((lo & 31) + width > 32) x |= (uint64_t)v[(lo >> 5) + 1] << 32;
  return (uint32_t)(x >> (lo & 31)) & ((1u << width) - 1);
}

static int get_signed(const svBitVecVal *v, int lo, int width) {
  int value = (int)get_bits(v, lo, width);
  return value >= 1 << (width - 1) ? value - (1 << width) : value;
}

static void put_bits(svBitVecVal *v, int lo, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    if ((value >> i) & 1) {
      v[bit >> 5] |= 1u << (bit & 31);
    } else {
      v[bit >> 5] &= ~(1u << (bit & 31));
    }
  }
}

static void fail(const char *text) {
  if (!failures) snprintf(message, sizeof(message), "cycle %lld: %s", (long long)cycle, text);
  failures++;
}

// -----------------------------------------------------------------------------
// Settings
// -----------------------------------------------------------------------------
static void default_cfg(void) {
  tm_cfg_t *c    = &drive.cfg;
  c->enable      = 0;
  c->freeze      = 0;
  c->offset_en   = 1;
  c->gain_en     = 1;
  c->skew_en     = 1;
  c->decided     = 1;
  c->win_log2    = 12;
  c->offset_step = STEP_ACQUIRE;
  c->gain_step   = STEP_ACQUIRE;
  c->trim_step   = STEP_ACQUIRE;
  c->sat_level   = SAT_LEVEL_RESET;
  c->sat_count   = SAT_COUNT_RESET;
  for (int s = 0; s < SLICES; s++) {
    drive.host.manual[s] = 0;
    drive.host.offset[s] = 0;
    drive.host.gain[s]   = TM_GAIN_UNITY;
    drive.host.trim[s]   = 0;
  }
}

static void set_steps(int step) {
  drive.cfg.offset_step = step;
  drive.cfg.gain_step   = step;
  drive.cfg.trim_step   = step;
}

// -----------------------------------------------------------------------------
// Channel
// -----------------------------------------------------------------------------
static void open_channel(const round_t *r) {
  if (chan) dm_chan_free(chan);
  chan = dm_chan_create(r->profile, 0, lanes);
  for (int s = 0; s < SLICES; s++) {
    slice_offset[s] = uniform(OFFSET_SPREAD);
    slice_gain[s]   = 1.0 + uniform(GAIN_SPREAD);
    slice_skew[s]   = uniform(SKEW_SPREAD);
    dm_chan_set_slice_offset(chan, s, slice_offset[s]);
    dm_chan_set_slice_gain(chan, s, slice_gain[s]);
    dm_chan_set_slice_skew(chan, s, slice_skew[s]);
  }
}

// Residual mismatch after the corrections, from the channel's own settings
static int check_residuals(const round_t *r, const char *when) {
  double gain_mean = 0.0;
  double skew_mean = 0.0;
  double worst_offset = 0.0;
  double worst_gain = 0.0;
  double worst_skew = 0.0;
  int    counted = 0;

  for (int s = 0; s < SLICES; s++) {
    if (s == held_slice) continue;
    gain_mean += slice_gain[s] * model.gain[s] / TM_GAIN_UNITY;
    skew_mean += slice_skew[s] * TRIM_UNIT + model.trim[s];
    counted++;
  }
  gain_mean /= counted;
  skew_mean /= counted;
  for (int s = 0; s < SLICES; s++) {
    if (s == held_slice) continue;
    double offset = (slice_offset[s] + model.offset[s] / 2.0) * model.gain[s] / TM_GAIN_UNITY;
    double gain   = slice_gain[s] * model.gain[s] / TM_GAIN_UNITY / gain_mean - 1.0;
    double skew   = slice_skew[s] * TRIM_UNIT + model.trim[s] - skew_mean;
    if (fabs(offset) > worst_offset) worst_offset = fabs(offset);
    if (fabs(gain) > worst_gain) worst_gain = fabs(gain);
    if (fabs(skew) > worst_skew) worst_skew = fabs(skew);
  }
  printf("tb_tical: %-8s %-10s cycle %9lld  offset %.2f LSB  gain %.2f %%  skew %.1f/1024 UI\n",
         dm_chan_profile_name(r->profile), when, (long long)cycle, worst_offset, worst_gain * 100.0,
         worst_skew);
  if (worst_offset > r->offset_limit || worst_gain > r->gain_limit || worst_skew > r->skew_limit) {
    char text[256];
    snprintf(text, sizeof(text), "%s residual above its limit (%.2f LSB, %.2f %%, %.1f/1024 UI)",
             dm_chan_profile_name(r->profile), r->offset_limit, r->gain_limit * 100.0, r->skew_limit);
    fail(text);
    return 1;
  }
  return 0;
}

// Sums of the port values over the slices of the last update
static void common_mode(int *gain_sum, int *trim_sum, int *gain_count, int *trim_count) {
  *gain_sum = *trim_sum = *gain_count = *trim_count = 0;
  for (int s = 0; s < SLICES; s++) {
    if (model.gain_mask >> s & 1) {
      *gain_sum += model.gain[s] - TM_GAIN_UNITY;
      (*gain_count)++;
    }
    if (model.skew_mask >> s & 1) {
      *trim_sum += model.trim[s];
      (*trim_count)++;
    }
  }
}

// -----------------------------------------------------------------------------
// Scenario
// -----------------------------------------------------------------------------
static void enter(int next) {
  stage         = next;
  stage_periods = 0;
  stage_cycles  = 0;
}

static void start_round(void) {
  const round_t *r = &ROUNDS[round_index];
  open_channel(r);
  default_cfg();
  drive.cfg.decided  = r->decided;
  drive.cfg.win_log2 = r->win_log2;
  held_slice          = -1;
  reset_left         = RESET_CYCLES;
  enter(STAGE_START);
}

// Start values for the limit cases, loaded while disabled. The common mode
// of the first update, set by the other 31 slices, carries the outlier past
// its limit in gain and in trim. For the lower limits the slice opposite the
// outlier also starts at the lowest offset and is stuck at +127, unflagged,
// and with the plain sample as its error it is pushed below the limit. A
// rail code flags a stuck slice whenever COUNT is below the period, so the
// random cases may not reach that limit.
static void load_outlier(int high) {
  outlier_slice = between(0, SLICES - 1);
  int opposite  = (outlier_slice + SLICES / 2) % SLICES;
  for (int s = 0; s < SLICES; s++) {
    if (s == outlier_slice) {
      drive.host.gain[s] = high ? TM_GAIN_MAX : 0;
      drive.host.trim[s] = high ? TM_TRIM_MAX : TM_TRIM_MIN;
    } else {
      drive.host.gain[s] = high ? BULK_GAIN_LOW : BULK_GAIN_HIGH;
      drive.host.trim[s] = high ? -BULK_TRIM : BULK_TRIM;
    }
    int floor_case = !high && s == opposite;
    drive.host.offset[s] = floor_case ? TM_OFFSET_MIN : 0;
    dm_chan_set_slice_saturate(chan, s, floor_case ? DM_CHAN_SAT_HIGH : DM_CHAN_SAT_OFF);
  }
  drive.cfg.sat_count = SAT_COUNT_NEVER;
  drive.cfg.decided   = high ? ROUNDS[round_index].decided : 0;
  drive.cfg.enable    = 0;
}

// Called after every commit of the model
static void on_commit(void) {
  const round_t *r = &ROUNDS[round_index];
  stage_periods++;
  cover_commits++;
  if (model.commit_update) cover_updates++;
  if (model.saturated) cover_saturated++;

  switch (stage) {
    case STAGE_ACQUIRE:
      if (stage_periods == r->acquire) {
        set_steps(r->track_step);
        enter(STAGE_TRACK);
      }
      break;

    case STAGE_TRACK:
      if (stage_periods == r->track) {
        check_residuals(r, "converged");
        if (round_index == 0) {
          double gain_sum = 0.0;
          double trim_sum = 0.0;
          for (int s = 0; s < SLICES; s++) {
            gain_sum += model.gain[s];
            trim_sum += model.trim[s];
          }
          long_gain_start = gain_sum / SLICES;
          long_trim_start = trim_sum / SLICES;
          enter(STAGE_LONG_RUN);
        } else if (++round_index < ROUNDS_COUNT) {
          start_round();
        } else {
          enter(STAGE_DONE);
        }
      }
      break;

    // Common trim and gain stay put (R7)
    case STAGE_LONG_RUN: {
      int gain_sum, trim_sum, gain_count, trim_count;
      common_mode(&gain_sum, &trim_sum, &gain_count, &trim_count);
      if (abs(gain_sum) > long_worst_gain) long_worst_gain = abs(gain_sum);
      if (abs(trim_sum) > long_worst_trim) long_worst_trim = abs(trim_sum);
      if (2 * abs(gain_sum) > gain_count + 2 || 2 * abs(trim_sum) > trim_count + 2)
        fail("common gain or trim off centre after an update");
      for (int s = 0; s < SLICES; s++) {
        if (model.trim[s] <= TM_TRIM_MIN || model.trim[s] >= TM_TRIM_MAX) fail("a trim reached its limit");
      }
      if (stage_periods == 120) {
        double gain_mean = 0.0;
        double trim_mean = 0.0;
        for (int s = 0; s < SLICES; s++) {
          gain_mean += model.gain[s];
          trim_mean += model.trim[s];
        }
        gain_mean /= SLICES;
        trim_mean /= SLICES;
        printf("tb_tical: long run, 120 updates: mean gain %.2f to %.2f, mean trim %.2f to %.2f,"
               " largest sums %d and %d\n",
               long_gain_start, gain_mean, long_trim_start, trim_mean, long_worst_gain, long_worst_trim);
        if (fabs(gain_mean - long_gain_start) > 1.0 || fabs(trim_mean - long_trim_start) > 1.0)
          fail("mean gain or trim moved over the long run");
        held_slice = between(0, SLICES - 1);
        dm_chan_set_slice_saturate(chan, held_slice, DM_CHAN_SAT_HIGH);
        drive.cfg.sat_level = SAT_LEVEL_NONE;
        held_offset  = model.offset[held_slice];
        held_gain    = model.gain[held_slice];
        for (int k = 0; k < 3; k++) held_trim[k] = model.trim[(held_slice + SLICES - 1 + k) % SLICES];
        enter(STAGE_SATURATE);
      }
      break;
    }

    // Saturated slice: own estimates and neighbour skews held (S4). The level
    // is out of reach, so the flag comes from the raw code at either rail.
    case STAGE_SATURATE:
      if (stage_periods == 6) dm_chan_set_slice_saturate(chan, held_slice, DM_CHAN_SAT_LOW);
      if (stage_periods >= 2) {
        if (!(model.saturated >> held_slice & 1)) fail("saturated slice not flagged");
        if (model.saturated & ~(1u << held_slice)) fail("a slice flagged that does not saturate");
      }
      if (model.offset[held_slice] != held_offset || model.gain[held_slice] != held_gain)
        fail("saturated slice moved its own offset or gain");
      for (int k = 0; k < 3; k++) {
        if (model.trim[(held_slice + SLICES - 1 + k) % SLICES] != held_trim[k])
          fail("trim of the saturated slice or a neighbour moved");
      }
      if (stage_periods == 12) {
        if (model.updates < 10) fail("updates stopped while one slice saturated");
        printf("tb_tical: slice %d at +127 and -128 for 6 periods each, its gain %d and trims "
               "%d %d %d held\n",
               held_slice, held_gain, held_trim[0], held_trim[1], held_trim[2]);
        dm_chan_set_slice_saturate(chan, held_slice, DM_CHAN_SAT_OFF);
        drive.cfg.sat_level = SAT_LEVEL_RESET;
        enter(STAGE_RELEASE);
      }
      break;

    case STAGE_RELEASE:
      if (stage_periods >= 2 && model.saturated) fail("saturation flag kept after the slice recovered");
      if (stage_periods == 40) {
        held_slice = -1;
        check_residuals(r, "recovered");
        dm_chan_set_los(chan, 1);
        held_updates = model.updates;
        enter(STAGE_LOS);
      }
      break;

    // No update from a window that saw loss of signal
    case STAGE_LOS:
      if (model.updates != held_updates) fail("update made during loss of signal");
      if (stage_periods == 6) {
        dm_chan_set_los(chan, 0);
        enter(STAGE_LOS_RETURN);
      }
      break;

    case STAGE_LOS_RETURN:
      if (stage_periods == 6) {
        if (model.updates < held_updates + 3) fail("updates did not resume after loss of signal");
        printf("tb_tical: loss of signal held %u updates, %u after its return\n", held_updates,
               model.updates - held_updates);
        int j = between(0, SLICES - 1);
        drive.host.manual[j] = 1;
        drive.host.offset[j] = between(TM_OFFSET_MIN, TM_OFFSET_MAX);
        drive.host.gain[j]   = between(0, TM_GAIN_MAX);
        drive.host.trim[j]   = between(TM_TRIM_MIN, TM_TRIM_MAX);
        held_slice            = j;
        enter(STAGE_MANUAL);
      }
      break;

    case STAGE_MANUAL:
      if (model.offset[held_slice] != drive.host.offset[held_slice] ||
          model.gain[held_slice] != drive.host.gain[held_slice] ||
          model.trim[held_slice] != drive.host.trim[held_slice])
        fail("manual slice does not carry its register values");
      cover_manual++;
      if (stage_periods == 5) {
        drive.host.manual[held_slice] = 0;
        drive.host.gain[held_slice]   = TM_GAIN_UNITY;
        held_slice                    = -1;
        drive.cfg.freeze             = 1;
        held_updates                 = model.updates;
        enter(STAGE_FREEZE);
      }
      break;

    case STAGE_FREEZE:
      if (model.updates != held_updates) fail("update made while frozen");
      if (stage_periods == 4) {
        drive.cfg.freeze = 0;
        enter(STAGE_DISABLE);
      }
      break;

    case STAGE_DISABLE:
      if (stage_periods == 3) enter(STAGE_RESET_MID);
      break;

    case STAGE_RESET_MID:
      if (stage_periods >= 2 && model.updates > 2) fail("update counter not cleared by rst_n");
      if (stage_periods == 3) {
        drive.cfg.win_log2 = 4;
        load_outlier(0);
        enter(STAGE_FLOOR);
      }
      break;

    // Enabled after the first snapshot, so the second period makes the update
    case STAGE_FLOOR:
      if (stage_periods == 2 &&
          (model.gain[outlier_slice] != 0 || model.trim[outlier_slice] != TM_TRIM_MIN))
        fail("outlier slice not clamped at its lower limits");
      if (stage_periods == 3) {
        load_outlier(1);
        enter(STAGE_CEILING);
      }
      break;

    case STAGE_CEILING:
      if (stage_periods == 2 &&
          (model.gain[outlier_slice] != TM_GAIN_MAX || model.trim[outlier_slice] != TM_TRIM_MAX))
        fail("outlier slice not clamped at its upper limits");
      if (stage_periods == 3) {
        for (int s = 0; s < SLICES; s++) {
          drive.host.gain[s] = TM_GAIN_UNITY;
          drive.host.trim[s] = 0;
        }
        drive.cfg.sat_count = SAT_COUNT_RESET;
        enter(STAGE_RANDOM);
      }
      break;

    case STAGE_RANDOM:
      if (stage_periods == 400) {
        round_index++;
        start_round();
      }
      break;

    default:
      break;
  }
}

// Settings changed at any cycle, in the stages that want it
static void per_cycle(void) {
  stage_cycles++;
  switch (stage) {
    case STAGE_START:
      if (--reset_left == 0) {
        drive.cfg.enable = 1;
        enter(STAGE_ACQUIRE);
      }
      break;

    // Disabled for a stretch inside a period: the ports carry the registers
    case STAGE_DISABLE:
      if (stage_cycles == 1000) drive.cfg.enable = 0;
      if (stage_cycles == 1500) drive.cfg.enable = 1;
      if (!drive.cfg.enable && model.gain[0] != drive.host.gain[0] && stage_cycles > 1002)
        fail("disabled unit does not pass the register values");
      break;

    // rst_n inside processing drops the update and resets the corrections
    case STAGE_RESET_MID:
      if (model.t == model.length + 30 && stage_periods == 1 && !reset_done) {
        reset_left = 3;
        reset_done = 1;
      }
      break;

    case STAGE_FLOOR:
    case STAGE_CEILING:
      if (stage_cycles == 20) drive.cfg.enable = 1;
      break;

    // Settings and manual slices changed at random cycles, short windows
    case STAGE_RANDOM:
      if (below(40) == 0) {
        tm_cfg_t *c = &drive.cfg;
        switch (below(12)) {
          case 0: c->win_log2 = between(0, 6); break;
          case 1: c->sat_level = between(60, 129); break;
          case 2: c->sat_count = between(0, 20); break;
          case 3: set_steps(between(0, 7)); break;
          case 4: c->offset_en = below(2); c->gain_en = below(2); c->skew_en = below(2); break;
          case 5: c->decided = below(2); break;
          case 6: c->freeze = below(4) == 0; break;
          case 7: c->enable = below(8) != 0; break;
          case 8: {
            int j = below(SLICES);
            drive.host.manual[j] = !drive.host.manual[j];
            drive.host.offset[j] = between(TM_OFFSET_MIN, TM_OFFSET_MAX);
            drive.host.gain[j]   = between(0, TM_GAIN_MAX);
            drive.host.trim[j]   = between(TM_TRIM_MIN, TM_TRIM_MAX);
            break;
          }
          case 9: dm_chan_set_slice_saturate(chan, below(SLICES), below(3) - 1); break;
          case 10: if (below(8) == 0) reset_left = between(1, 3); break;
          default: c->offset_step = between(5, 7); break;
        }
      }
      if (!drive.cfg.enable && below(4) == 0) drive.cfg.enable = 1;
      break;

    default:
      break;
  }
}

// -----------------------------------------------------------------------------
// Comparison with the unit
// -----------------------------------------------------------------------------
static int compare(svBit cal_enable, const svBitVecVal *cal_offset, const svBitVecVal *cal_gain,
                   const svBitVecVal *cal_trim, const svBitVecVal *saturated, int level, int updates) {
  char text[256];
  if ((int)cal_enable != previous_enable) {
    fail("cal.enable differs from the enable setting");
    return 1;
  }
  for (int s = 0; s < SLICES; s++) {
    int offset = get_signed(cal_offset, s * 8, 8);
    int gain   = (int)get_bits(cal_gain, s * 10, 10);
    int trim   = get_signed(cal_trim, s * 6, 6);
    if (offset != model.offset[s] || gain != model.gain[s] || trim != model.trim[s]) {
      if (getenv("TICAL_DPI_TRACE"))
        for (int k = 0; k < SLICES; k++)
          fprintf(stderr, "%2d: unit %4d %4d %3d model %4d %4d %3d sums %lld %lld %lld\n", k,
                  get_signed(cal_offset, k * 8, 8), (int)get_bits(cal_gain, k * 10, 10),
                  get_signed(cal_trim, k * 6, 6), model.offset[k], model.gain[k], model.trim[k],
                  (long long)model.sum_offset[k], (long long)model.sum_magnitude[k],
                  (long long)model.sum_skew[k]);
      snprintf(text, sizeof(text),
               "slice %d: unit offset %d gain %d trim %d, model %d %d %d (period cycle %d)", s,
               offset, gain, trim, model.offset[s], model.gain[s], model.trim[s], model.t);
      fail(text);
      return 1;
    }
  }
  if (get_bits(saturated, 0, 16) != (model.saturated & 0xFFFF) ||
      get_bits(saturated, 16, 16) != model.saturated >> 16 || (uint32_t)updates != model.updates ||
      level != model.level) {
    snprintf(text, sizeof(text), "status: unit saturated %08x updates %u level %d, model %08x %u %d",
             get_bits(saturated, 0, 16) | get_bits(saturated, 16, 16) << 16, (uint32_t)updates, level,
             model.saturated, model.updates, model.level);
    fail(text);
    return 1;
  }
  return 0;
}

// -----------------------------------------------------------------------------
// DPI
// -----------------------------------------------------------------------------
#ifdef __cplusplus
extern "C" {
#endif

int tical_dpi_init(int seed, int width) {
  if (width < SLICES || width > TM_LANES_MAX || width % SLICES) return -1;
  lanes = width;
  rng   = 0x9E3779B97F4A7C15ull ^ (uint64_t)(uint32_t)seed * 0x2545F4914F6CDD1Dull;
  if (!rng) rng = 1;
  tm_init(&model, lanes);
  memset(&drive, 0, sizeof(drive));
  memset(rail_ring, 0, sizeof(rail_ring));
  round_index = 0;
  start_round();
  return 0;
}

const char *tical_dpi_message(void) { return message; }

// One cycle: returns 0 to go on, 1 when done, -1 on a failure (see message)
int tical_dpi_cycle(svBit in_valid, const svBitVecVal *in_sample, svBit los, svBit cal_enable,
                    const svBitVecVal *cal_offset, const svBitVecVal *cal_gain,
                    const svBitVecVal *cal_trim, const svBitVecVal *saturated, int level,
                    int updates, const svBitVecVal *trim_port, svBit *rst_n, svBit *valid,
                    svBitVecVal *sample, int *cfg, svBitVecVal *manual, svBitVecVal *offset,
                    svBitVecVal *gain, svBitVecVal *trim) {
  cycle++;

  if (known && compare(cal_enable, cal_offset, cal_gain, cal_trim, saturated, level, updates))
    return -1;

  // New settings and reset for the edge ending this cycle
  per_cycle();
  if (stage == STAGE_DONE) {
    printf("tb_tical: %lld cycles, %ld periods, %ld updates, %ld with a saturated slice, "
           "%ld manual checks\n",
           (long long)cycle, cover_commits, cover_updates, cover_saturated, cover_manual);
    printf("tb_tical: clamps at the low and high limit: offset %ld %ld, gain %ld %ld, trim %ld %ld\n",
           model.offset_clamps[0], model.offset_clamps[1], model.gain_clamps[0], model.gain_clamps[1],
           model.trim_clamps[0], model.trim_clamps[1]);
    for (int k = 0; k < 2; k++) {
      if (!model.offset_clamps[k] || !model.gain_clamps[k] || !model.trim_clamps[k])
        fail("a correction never reached one of its limits");
    }
    return failures ? -1 : 1;
  }
  drive.rst_n = reset_left > 0 ? 0 : 1;
  if (reset_left > 0 && stage != STAGE_START) reset_left--;

  // The unit sees the corrected vector now at the ingress output
  drive.valid = in_valid;
  drive.los   = los;
  for (int p = 0; p < lanes; p++) drive.sample[p] = (int8_t)get_bits(in_sample, 8 * p, 8);
  drive.rail = rail_ring[cycle % INGRESS_CYCLES];
  previous_enable = drive.cfg.enable;
  tm_cycle(&model, &drive);
  if (!drive.rst_n || !drive.cfg.enable) known = 1;

  // The unit takes these settings at the edge the model just stepped, so a
  // change made on a commit goes out with the next cycle
  tm_in_t applied = drive;
  if (model.committed) on_commit();
  if (failures) return -1;

  // Next raw vector from the channel with the trims on the port
  int   trims[SLICES];
  int8_t raw[TM_LANES_MAX];
  for (int s = 0; s < SLICES; s++) trims[s] = get_signed(trim_port, 6 * s, 6);
  dm_chan_step(chan, 0, trims, raw);
  for (int p = 0; p < lanes; p++) put_bits(sample, 8 * p, 8, (uint8_t)raw[p]);
  rail_ring[cycle % INGRESS_CYCLES] = 0;
  for (int s = 0; s < SLICES; s++)
    if (raw[s] == 127 || raw[s] == -128) rail_ring[cycle % INGRESS_CYCLES] |= 1u << s;

  // Gaps in valid are kept to the manual stage. Dropped vectors cost the
  // converged checks some margin, and the reset a few stages later clears
  // the state, so the clamp coverage of the later stages is kept. A fixed
  // beat leaves the random draws as they were.
  *valid = stage != STAGE_MANUAL || cycle % GAP_PERIOD != 0;
  *rst_n = applied.rst_n;

  // Settings
  const tm_cfg_t *c = &applied.cfg;
  cfg[0]  = c->enable;
  cfg[1]  = c->freeze;
  cfg[2]  = c->offset_en;
  cfg[3]  = c->gain_en;
  cfg[4]  = c->skew_en;
  cfg[5]  = c->decided;
  cfg[6]  = c->win_log2;
  cfg[7]  = c->offset_step;
  cfg[8]  = c->gain_step;
  cfg[9]  = c->trim_step;
  cfg[10] = c->sat_level;
  cfg[11] = c->sat_count;
  for (int s = 0; s < SLICES; s++) {
    put_bits(manual, s, 1, (uint32_t)applied.host.manual[s]);
    put_bits(offset, 8 * s, 8, (uint32_t)applied.host.offset[s] & 0xFF);
    put_bits(gain, 10 * s, 10, (uint32_t)applied.host.gain[s]);
    put_bits(trim, 6 * s, 6, (uint32_t)applied.host.trim[s] & 0x3F);
  }
  return 0;
}

#ifdef __cplusplus
}
#endif
