// =============================================================================
// mlse8_dpi.c : eight-state MLSE unit stimulus and comparison
// =============================================================================
#include "svdpi.h"

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dm_bt.h"
#include "dm_bt_mlse8.h"
#include "dm_chan.h"

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define Y_BITS         10
#define Y_MIN          (-512)
#define Y_MAX          511
#define ENTRIES        DM_BT_MLSE8_ENTRIES
#define STATES         DM_BT_MLSE8_STATES
#define SYMBOLS        4
#define BLOCK          32
#define WARMUP         16
#define STEPS          64
#define LAST_DECIDED   (WARMUP + BLOCK - 1)
#define DIFF_MAX       127
#define BM_MAX         2047
#define MARGIN_MAX     2047
#define SHIFT_COUNT    8
#define LATENCY        50
#define CFG_DELAY      10
#define RESET_REACH    10     // rst_n must be high from cycle c - 10 for vector c
#define QUIET_CYCLES   10     // ffe_in.valid low after every rst_n low
#define LANES_MAX      256
#define HISTORY        128
#define COUNT_LIMIT    0xFFFFFFFFull
#define NO_TAG         (-1)
#define NARROW_HALF    4096   // a 13-bit metric wraps past this difference

#define POINTS_FILE    "dv/tests/cases/snr_points_8.txt"
#define PROFILES       3
#define PROFILE_LEN    (1 << 17)
#define PROFILE_LANES  224
#define PROFILE_CURSOR 8
#define LEVEL_LSB      64.0
#define PROFILE_BELOW_DB 1.5
#define SATURATED_BITS 0xe16b6e7ff3b87cbdull
#define SATURATED_Y    400

typedef struct {
  int shift;
  int margin;
} setting_t;

enum {
  PHASE_RANDOM,
  PHASE_CLEAN,
  PHASE_NOISY,
  PHASE_NEAR,
  PHASE_FULL_SCALE,
  PHASE_TIES,
  PHASE_STICKY,
  PHASE_CHURN,
  PHASE_TOGGLE,
  PHASE_RESET,
  PHASE_CLEAR,
  PHASE_PROFILE,
  PHASE_SATURATED,
  PHASE_KINDS
};

typedef struct {
  int       rst_n;
  int       valid;
  int       enable;
  int       clear;
  int       taken;
  int16_t   y[LANES_MAX];
  uint8_t   sent[LANES_MAX];
  int16_t   table[ENTRIES];
  setting_t cfg_in;
  setting_t cfg_used;
  int       tag;              // clean stream through one table
  int       phase;
} cycle_record_t;

typedef struct {
  uint8_t sym[BLOCK];
  uint8_t rel[BLOCK];
  int     merge_event;
} block_result_t;

// -----------------------------------------------------------------------------
// Coverage
// -----------------------------------------------------------------------------
typedef struct {
  long vectors;
  long blocks;
  long acs_ties;
  long path_ties;
  long full_ties;
  long best_ties;
  long diff_saturated;
  long bm_saturated;
  long wraps;
  long merges;
  long margin_at;
  long margin_below;
  long margin_zero;
  long margin_one;
  long margin_full;
  long shift_used[SHIFT_COUNT];
  long y_on_level;
  long y_full_scale;
  long clean_checked;
  long wide_spread;           // metric spread above BMmax
  long narrow_wrap;           // candidate difference past the 13-bit range
  long profile_vectors;
  long saturated_vectors;
  long directed_blocks;
  long clean_events;          // noiseless blocks left out as events
} mlse_coverage_t;

static mlse_coverage_t cover;
static int             counting;

static long n_outputs, n_idle_checks, n_counter_checks, n_resets_short, n_resets_long,
            n_resets_in_flight, n_clears, n_clears_on_increment, n_enable_gaps[4],
            n_valid_gaps[4], n_cfg_changes, n_table_changes, n_undecided;

// -----------------------------------------------------------------------------
// Reference block
// -----------------------------------------------------------------------------
static char reference_error[256];

static int popcount8(unsigned value) {
  int count = 0;
  for (; value; value &= value - 1) count++;
  return count;
}

static void count_saturations(const int16_t *y, const int16_t *table, int shift) {
  for (int j = 0; j < STEPS; j++)
    for (int i = 0; i < ENTRIES; i++) {
      int diff = abs(y[j] - table[i]);
      if (diff > DIFF_MAX) cover.diff_saturated++;
      if (dm_bt_mlse_bm(y[j], table[i], shift) == BM_MAX) cover.bm_saturated++;
    }
}

// Returns 0, or -1 when the modulo run of the model disagrees with its exact
// shadow, which the datasheet excludes at the build width.
static int run_block(const int16_t *y, const int16_t *table, setting_t cfg,
                     block_result_t *result) {
  dm_bt_mlse8_run_t run;
  dm_bt_mlse8_acs(y, table, cfg.shift, cfg.margin, DM_BT_MLSE8_PM_BITS, &run);
  if (run.mismatches) {
    snprintf(reference_error, sizeof(reference_error),
             "%d compares of the modulo run differ from the exact one", run.mismatches);
    return -1;
  }
  result->merge_event = dm_bt_mlse8_decide(&run, result->sym, result->rel);
  if (!counting) return 0;

  // coverage along the decided path
  int state = run.best;
  for (int j = STEPS - 1; j >= WARMUP; j--) {
    if (j <= LAST_DECIDED) {
      cover.path_ties += run.tie[j] >> state & 1;
      cover.margin_at += run.margin_at[j] >> state & 1;
      cover.margin_below += run.margin_below[j] >> state & 1;
    }
    int k = run.decision[j] >> (2 * state) & 3;
    state = 4 * (k >> 1) + 2 * (state & 1) + (k & 1);
  }
  for (int j = 0; j < STEPS; j++) cover.acs_ties += popcount8(run.tie[j]);
  cover.full_ties += run.full_ties;
  cover.wraps += run.wraps;
  cover.best_ties += run.best_tie;
  cover.merges += result->merge_event;
  if (run.spread > BM_MAX) cover.wide_spread++;
  if (run.gap >= NARROW_HALF) cover.narrow_wrap++;
  count_saturations(y, table, cfg.shift);

  int directed = cfg.shift <= 2;
  for (int j = 0; j < STEPS; j++) directed &= y[j] == 0;
  for (int i = 0; i < ENTRIES; i++) directed &= table[i] == ((SATURATED_BITS >> i & 1) ? SATURATED_Y : 0);
  cover.directed_blocks += directed;
  return 0;
}

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
static int            lanes;
static int            blocks;
static int64_t        cycle = -1;
static int64_t        cycles_total;
static uint64_t       rng;
static char           message[1024];
static int            trace;
static cycle_record_t history[HISTORY];
static setting_t      cfg_pipe[CFG_DELAY];
static int64_t        last_reset = -1000;
static int            counters_known;
static uint64_t       merges_count, vectors_count;

static int            expect_valid;
static uint8_t        expect_sym[LANES_MAX];
static uint8_t        expect_rel[LANES_MAX];
static int            expect_merges;

static cycle_record_t *record(int64_t at) { return &history[at & (HISTORY - 1)]; }

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
static uint64_t next_u64(void) {
  rng ^= rng << 13;
  rng ^= rng >> 7;
  rng ^= rng << 17;
  return rng;
}

static int below(int n) { return (int)(next_u64() % (uint64_t)n); }

static int between(int low, int high) { return low + below(high - low + 1); }

static int chance(int percent) { return below(1000) < percent * 10; }

static int clamp_y(int value) { return value < Y_MIN ? Y_MIN : value > Y_MAX ? Y_MAX : value; }

// -----------------------------------------------------------------------------
// Packed vectors
// -----------------------------------------------------------------------------
static uint32_t get_bits(const svBitVecVal *v, int lo, int width) {
  uint64_t x = v[lo >> 5];
  if ((lo & 31) + width > 32) x |= (uint64_t)v[(lo >> 5) + 1] << 32;
  return (uint32_t)(x >> (lo & 31)) & ((1u << width) - 1);
}

static void put_bits(svBitVecVal *v, int lo, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    int bit = lo + i;
    if ((value >> i) & 1) v[bit >> 5] |= 1u << (bit & 31);
  }
}

static void clear_bits(svBitVecVal *v, int width) {
  for (int w = 0; w < (width + 31) / 32; w++) v[w] = 0;
}

// -----------------------------------------------------------------------------
// Expected result of one vector
// -----------------------------------------------------------------------------
static int decided(int64_t c) {
  if (c < 1) return 0;
  if (!record(c - 1)->taken || !record(c)->taken || !record(c + 1)->taken) return 0;
  return last_reset < c - RESET_REACH;
}

static void block_input(int64_t c, int b, int16_t *y) {
  for (int j = 0; j < STEPS; j++) {
    int q = BLOCK * b - WARMUP + j;
    if (q < 0) y[j] = record(c - 1)->y[q + lanes];
    else if (q >= lanes) y[j] = record(c + 1)->y[q - lanes];
    else y[j] = record(c)->y[q];
  }
}

static void print_block(int64_t c, int b) {
  int16_t y[STEPS];
  cycle_record_t *r = record(c);
  block_input(c, b, y);
  printf("block %d of the vector of cycle %lld, SHIFT %d, MARGIN %d\n", b, (long long)c,
         r->cfg_used.shift, r->cfg_used.margin);
  printf("table:");
  for (int i = 0; i < ENTRIES; i++) printf(" %d", r->table[i]);
  printf("\ny at steps 0..63:");
  for (int j = 0; j < STEPS; j++) printf(" %d", y[j]);
  printf("\n");
}

static int expect_vector(int64_t c) {
  cycle_record_t *r = record(c);
  int clean = r->tag != NO_TAG && record(c - 1)->tag == r->tag && record(c + 1)->tag == r->tag;
  expect_merges = 0;
  for (int b = 0; b < blocks; b++) {
    int16_t        y[STEPS];
    block_result_t result;
    block_input(c, b, y);
    if (run_block(y, r->table, r->cfg_used, &result)) {
      snprintf(message, sizeof(message), "reference self-check, vector of cycle %lld block %d: %s",
               (long long)c, b, reference_error);
      return -1;
    }
    memcpy(&expect_sym[BLOCK * b], result.sym, BLOCK);
    memcpy(&expect_rel[BLOCK * b], result.rel, BLOCK);
    expect_merges += result.merge_event;
  }
  cover.vectors++;
  cover.blocks += blocks;
  if (r->phase == PHASE_PROFILE) cover.profile_vectors++;
  if (r->phase == PHASE_SATURATED) cover.saturated_vectors++;
  cover.shift_used[r->cfg_used.shift]++;
  if (r->cfg_used.margin == 0) cover.margin_zero++;
  if (r->cfg_used.margin == 1) cover.margin_one++;
  if (r->cfg_used.margin == MARGIN_MAX) cover.margin_full++;
  for (int p = 0; p < lanes; p++) {
    if (r->y[p] == Y_MIN || r->y[p] == Y_MAX) cover.y_full_scale++;
    for (int i = 0; i < ENTRIES; i++)
      if (r->y[p] == r->table[i]) {
        cover.y_on_level++;
        break;
      }
  }

  // A noiseless stream through a table whose symbol groups stay apart must
  // come back unchanged, so this guards the reference itself.
  if (clean) {
    int apart = 1;
    for (int i = 0; i < ENTRIES; i++)
      for (int k = 0; k < ENTRIES; k++)
        if ((i >> 4) != (k >> 4)) {
          int diff = abs(r->table[i] - r->table[k]);
          if (diff > DIFF_MAX) diff = DIFF_MAX;
          if (((diff * diff) >> r->cfg_used.shift) < 1) apart = 0;
        }
    // The warm-up starts with every survivor bit at 0, so a block whose
    // a[n-2] before it is +1 or +3 can settle on another path. Overlap-deficit
    // events are left out of the check.
    if (apart) {
      cover.clean_checked++;
      for (int p = 0; p < lanes; p++) {
        if (p % BLOCK == 0) {
          int16_t y[STEPS];
          block_input(c, p / BLOCK, y);
          if (dm_bt_mlse8_deficit(y, r->table, r->cfg_used.shift)) {
            cover.clean_events++;
            p += BLOCK - 1;
            continue;
          }
        }
        if (expect_sym[p] != r->sent[p]) {
          snprintf(message, sizeof(message),
                   "reference self-check, vector of cycle %lld position %d: noiseless symbol %d "
                   "decided as %d",
                   (long long)c, p, r->sent[p], expect_sym[p]);
          return -1;
        }
      }
    }
  }
  return 0;
}

// -----------------------------------------------------------------------------
// Stimulus plan
// -----------------------------------------------------------------------------
static const char *phase_names[PHASE_KINDS] = {
    "random", "clean", "noisy", "near", "full-scale", "ties", "sticky",
    "churn", "toggle", "reset", "clear", "profile", "saturated"};

static int       phase;
static int64_t   phase_until;
static int       phases_started;
static long      phase_cycles[PHASE_KINDS];
static int16_t   table_now[ENTRIES];
static setting_t cfg_now;
static int       table_id;
static int       table_apart;
static int       noise;
static int       gap_left;
static int       valid_gap_left;
static int64_t   reset_at = -1;
static int       reset_len;
static int       last_symbol;
static int       symbol_before;
static int       saturated_directed;
static int       enable_run, valid_run;

static const int lev[SYMBOLS] = {-3, -1, 1, 3};

static void table_pam(void) {
  int scale = between(30, 110);
  int alpha = below(4) ? between(0, 230) : 0;
  int beta = below(4) ? between(-60, 150) : 0;
  int skew = below(3) ? between(-12, 12) : 0;
  for (int i = 0; i < ENTRIES; i++) {
    int value = (scale * (256 * lev[i >> 4] + alpha * lev[(i >> 2) & 3] + beta * lev[i & 3]) +
                 128) >> 8;
    if (i >> 4 == 3) value -= skew;
    table_now[i] = (int16_t)clamp_y(value);
  }
  table_apart = 1;
}

static void table_random(void) {
  for (int i = 0; i < ENTRIES; i++) table_now[i] = (int16_t)between(Y_MIN, Y_MAX);
  table_apart = 0;
}

static void table_extreme(void) {
  for (int i = 0; i < ENTRIES; i++) {
    switch (below(4)) {
      case 0: table_now[i] = Y_MIN; break;
      case 1: table_now[i] = Y_MAX; break;
      case 2: table_now[i] = (int16_t)between(Y_MIN, Y_MIN + 140); break;
      default: table_now[i] = (int16_t)between(Y_MAX - 140, Y_MAX); break;
    }
  }
  table_apart = 0;
}

// Symmetric, repeated or partly equal entries, so candidates tie
static void table_tied(void) {
  int style = below(5);
  if (style == 0) {
    int value = between(-100, 100);
    for (int i = 0; i < ENTRIES; i++) table_now[i] = (int16_t)value;
  } else if (style == 1) {
    table_pam();
    for (int i = 0; i < ENTRIES / 2; i++) table_now[ENTRIES - 1 - i] = (int16_t)clamp_y(-table_now[i]);
  } else if (style == 2) {
    table_pam();
    for (int k = 0; k < 12; k++) table_now[below(ENTRIES)] = table_now[below(ENTRIES)];
  } else if (style == 3) {
    // no dependence on a'', so the two members of every subset tie
    table_pam();
    for (int i = 0; i < ENTRIES; i++) table_now[i] = table_now[i & ~3];
  } else {
    int pool[3] = {between(-60, 60), between(-60, 60), between(-60, 60)};
    for (int i = 0; i < ENTRIES; i++) table_now[i] = (int16_t)pool[below(3)];
  }
  table_apart = 0;
}

// Every state prefers to stay, so the eight tracebacks do not meet
static void table_sticky(void) {
  int base = between(-40, 40);
  for (int i = 0; i < ENTRIES; i++) {
    int a = i >> 4, previous = (i >> 2) & 3;
    table_now[i] = (int16_t)(a == previous ? base + between(-2, 2)
                                           : clamp_y(base + (below(2) ? 1 : -1) * between(60, 400)));
  }
  table_apart = 0;
}

// Every branch metric 0 or BMmax at y = 0 and SHIFT 2 or less. Half of the
// tables are the pattern whose block reaches a candidate difference of
// 3 BMmax, driven with y at 0 throughout, the others random patterns.
static void table_saturated(void) {
  saturated_directed = below(2);
  uint64_t bits = saturated_directed ? SATURATED_BITS : next_u64();
  int      sign = saturated_directed || below(4) ? 1 : -1;
  for (int i = 0; i < ENTRIES; i++) table_now[i] = (int16_t)((bits >> i & 1) ? sign * SATURATED_Y : 0);
  table_apart = 0;
}

// -----------------------------------------------------------------------------
// Profile streams
// -----------------------------------------------------------------------------
// FFE output of the double-precision design for the profile's target, 1.5 dB
// below its eight-state SNR point, at 64 y LSB per level, with the design's
// table in the same units
typedef struct {
  int16_t y[PROFILE_LEN];
  uint8_t sent[PROFILE_LEN];
  int16_t table[ENTRIES];
} profile_stream_t;

static profile_stream_t *streams;
static int               stream_now;
static int64_t           stream_at;

static int clamp_real(double value) { return clamp_y((int)floor(value + 0.5)); }

static int read_point(int profile, double *snr, double *alpha, double *beta) {
  FILE *in = fopen(POINTS_FILE, "r");
  char  line[512];
  if (!in) return -1;
  while (fgets(line, sizeof(line), in)) {
    int  index;
    char name[32];
    if (line[0] == '#') continue;
    if (sscanf(line, "%d %31s %lf %lf %lf", &index, name, snr, alpha, beta) == 5 &&
        index == profile) {
      fclose(in);
      return 0;
    }
  }
  fclose(in);
  return -1;
}

static int make_stream(int profile, profile_stream_t *out) {
  double snr, alpha, beta, coef[DM_CHAN_TAPS], scale, levels[ENTRIES];
  if (read_point(profile, &snr, &alpha, &beta)) return -1;
  dm_chan_t *c = dm_chan_create(profile, 0, PROFILE_LANES);
  if (!c) return -1;
  dm_chan_set_snr_db(c, snr - PROFILE_BELOW_DB);
  if (dm_chan_design_target2_real(c, PROFILE_CURSOR, alpha, beta, coef, &scale) ||
      dm_chan_design_levels64(c, PROFILE_CURSOR, coef, levels)) {
    dm_chan_free(c);
    return -1;
  }
  double factor = LEVEL_LSB / scale;
  for (int i = 0; i < ENTRIES; i++) out->table[i] = (int16_t)clamp_real(levels[i] * factor);

  int     vectors = PROFILE_LEN / PROFILE_LANES + 2;
  double *x = (double *)malloc((size_t)vectors * PROFILE_LANES * sizeof(double));
  int8_t  samples[PROFILE_LANES];
  if (!x) return -1;
  for (int v = 0; v < vectors; v++) {
    dm_chan_step(c, 0, NULL, samples);
    dm_chan_last_analog(c, x + (int64_t)v * PROFILE_LANES);
  }
  for (int k = 0; k < PROFILE_LEN; k++) {
    double z = 0.0;
    for (int t = 0; t < DM_CHAN_TAPS; t++) z += coef[t] * x[k + PROFILE_LANES + PROFILE_CURSOR - t];
    out->y[k] = (int16_t)clamp_real(z * factor);
    out->sent[k] = (uint8_t)dm_chan_tx_symbol(c, k + PROFILE_LANES);
  }
  free(x);
  dm_chan_free(c);
  return 0;
}

static void new_table(void) {
  table_id++;
  n_table_changes++;
  switch (phase) {
    case PHASE_CLEAN: table_pam(); break;
    case PHASE_NOISY: below(3) ? table_pam() : table_random(); break;
    case PHASE_NEAR: below(2) ? table_pam() : table_random(); break;
    case PHASE_FULL_SCALE: table_extreme(); break;
    case PHASE_TIES: table_tied(); break;
    case PHASE_STICKY: table_sticky(); break;
    case PHASE_SATURATED: table_saturated(); break;
    case PHASE_PROFILE: memcpy(table_now, streams[stream_now].table, sizeof(table_now)); break;
    default:
      switch (below(5)) {
        case 0: table_random(); break;
        case 1: table_extreme(); break;
        case 2: table_tied(); break;
        default: table_pam(); break;
      }
  }
}

static int random_margin(void) {
  switch (below(8)) {
    case 0: return 0;
    case 1: return 1;
    case 2: return MARGIN_MAX;
    case 3: return between(2, 16);
    case 4: return between(0, MARGIN_MAX);
    case 5: return between(100, 600);
    default: return between(2, 80);
  }
}

static void new_cfg(void) {
  n_cfg_changes++;
  cfg_now.shift = below(SHIFT_COUNT);
  cfg_now.margin = random_margin();
  if (phase == PHASE_FULL_SCALE && below(2)) cfg_now.shift = below(3);
  if (phase == PHASE_CLEAN) cfg_now.margin = between(0, 40);
  if (phase == PHASE_SATURATED) cfg_now.shift = below(3);
  if (phase == PHASE_PROFILE) cfg_now.shift = between(2, 4);
}

static void start_phase(void) {
  phase = phases_started < PHASE_KINDS ? phases_started : below(PHASE_KINDS);
  phases_started++;
  phase_until = cycle + between(400, 1600);
  noise = phase == PHASE_NOISY ? between(1, 40) : 0;
  if (phase == PHASE_PROFILE) {
    stream_now = below(PROFILES);
    stream_at = below(PROFILE_LEN);
  }
  new_table();
  new_cfg();
}

static int make_y(uint8_t *sent) {
  int a = below(SYMBOLS);
  int on_level = table_now[16 * a + 4 * last_symbol + symbol_before];
  int value;
  switch (phase) {
    case PHASE_PROFILE:
      a = streams[stream_now].sent[stream_at];
      value = streams[stream_now].y[stream_at];
      stream_at = (stream_at + 1) % PROFILE_LEN;
      break;
    case PHASE_SATURATED:
      value = saturated_directed || below(20) ? 0 : (below(2) ? SATURATED_Y : -SATURATED_Y);
      break;
    case PHASE_CLEAN: value = on_level; break;
    case PHASE_NOISY: value = on_level + between(-noise, noise); break;
    case PHASE_NEAR: value = table_now[below(ENTRIES)] + between(-2, 2); break;
    case PHASE_FULL_SCALE:
      value = below(10) < 7 ? (below(2) ? Y_MIN : Y_MAX) : between(Y_MIN, Y_MAX);
      break;
    case PHASE_TIES:
      switch (below(4)) {
        case 0: value = 0; break;
        case 1: value = table_now[below(ENTRIES)]; break;
        case 2: value = (table_now[below(ENTRIES)] + table_now[below(ENTRIES)]) / 2; break;
        default: value = between(-3, 3); break;
      }
      break;
    case PHASE_STICKY: value = table_now[21 * below(SYMBOLS)] + between(-3, 3); break;
    default:
      switch (below(6)) {
        case 0: value = between(Y_MIN, Y_MAX); break;
        case 1: value = below(2) ? Y_MIN : Y_MAX; break;
        case 2: value = on_level + between(-2, 2); break;
        default: value = on_level + between(-30, 30); break;
      }
  }
  *sent = (uint8_t)a;
  symbol_before = last_symbol;
  last_symbol = a;
  return clamp_y(value);
}

static void count_gap(long *bins, int length) {
  if (length <= 0) return;
  bins[length > 3 ? 3 : length - 1]++;
}

// Inputs of the current cycle into its record
static void stimulus(cycle_record_t *r) {
  if (cycle >= phase_until) start_phase();
  phase_cycles[phase]++;

  // resets, short and long, in traffic
  int rst_n = 1;
  if (cycle < 3) rst_n = 0;
  if (reset_at < 0 || cycle >= reset_at + reset_len) {
    if (cycle >= 3 && (phase == PHASE_RESET ? chance(1) : below(4000) == 0)) {
      reset_at = cycle;
      reset_len = below(3) ? 1 : between(2, below(4) ? 6 : 40);
      if (reset_len == 1) n_resets_short++;
      else n_resets_long++;
      int in_flight = 0;
      for (int64_t c = cycle - LATENCY + 1; c < cycle; c++)
        if (c >= 1 && record(c)->taken && record(c - 1)->taken && last_reset < c - RESET_REACH)
          in_flight = 1;
      n_resets_in_flight += in_flight;
    }
  }
  if (reset_at >= 0 && cycle >= reset_at && cycle < reset_at + reset_len) rst_n = 0;
  r->rst_n = rst_n;

  // settings
  int table_rate = phase == PHASE_CHURN ? 100 : phase == PHASE_CLEAN ? 0 : 1;
  int cfg_rate = phase == PHASE_CHURN ? 100 : 1;
  if (chance(table_rate)) new_table();
  if (chance(cfg_rate)) new_cfg();
  memcpy(r->table, table_now, sizeof(table_now));
  r->cfg_in = cfg_now;
  r->cfg_used = cfg_pipe[CFG_DELAY - 1];

  // enable and valid gaps
  if (gap_left > 0) gap_left--;
  else if (phase == PHASE_TOGGLE ? chance(8) : below(3000) == 0) {
    static const int lengths[6] = {1, 2, 3, 4, 7, 25};
    gap_left = lengths[below(6)];
  }
  r->enable = gap_left == 0 ? 1 : 0;
  if (phase == PHASE_TOGGLE && chance(1)) r->enable = 1;

  if (valid_gap_left > 0) valid_gap_left--;
  else if (phase == PHASE_TOGGLE ? chance(6) : below(2000) == 0) valid_gap_left = between(1, 6);
  int quiet = cycle <= last_reset + QUIET_CYCLES || !rst_n;
  r->valid = !quiet && valid_gap_left == 0;
  r->taken = r->valid && r->enable;

  if (!quiet) {
    if (!r->enable) enable_run++;
    else {
      count_gap(n_enable_gaps, enable_run);
      enable_run = 0;
    }
    if (!r->valid) valid_run++;
    else {
      count_gap(n_valid_gaps, valid_run);
      valid_run = 0;
    }
  } else {
    enable_run = valid_run = 0;
  }

  // samples
  for (int p = 0; p < lanes; p++) r->y[p] = (int16_t)make_y(&r->sent[p]);
  r->tag = (phase == PHASE_CLEAN && table_apart) ? table_id : NO_TAG;
  r->phase = phase;

  // counter clear, often on an increment
  int clear_rate = phase == PHASE_CLEAR ? 8 : 0;
  r->clear = chance(clear_rate) || below(1500) == 0;
  if (phase == PHASE_CLEAR && expect_valid && chance(15)) r->clear = 1;
  if (r->clear) n_clears++;
  if (r->clear && expect_valid && rst_n) n_clears_on_increment++;
}

// Register updates at the edge that ends the current cycle
static void clock_edge(const cycle_record_t *r) {
  if (!r->rst_n) {
    for (int k = 0; k < CFG_DELAY; k++) cfg_pipe[k] = r->cfg_in;
  } else {
    for (int k = CFG_DELAY - 1; k > 0; k--) cfg_pipe[k] = cfg_pipe[k - 1];
    cfg_pipe[0] = r->cfg_in;
  }

  if (!r->rst_n || r->clear) {
    merges_count = 0;
    vectors_count = 0;
    if (!r->rst_n) counters_known = 1;
  } else if (expect_valid) {
    merges_count += (uint64_t)expect_merges;
    vectors_count += 1;
    if (merges_count > COUNT_LIMIT) merges_count = COUNT_LIMIT;
    if (vectors_count > COUNT_LIMIT) vectors_count = COUNT_LIMIT;
  }
  if (!r->rst_n) last_reset = cycle;
}

// -----------------------------------------------------------------------------
// Comparison of the current cycle
// -----------------------------------------------------------------------------
static int compare(int out_valid, int out_mlse, const svBitVecVal *out_y,
                   const svBitVecVal *out_sym, const svBitVecVal *out_rel, uint32_t merges,
                   uint32_t vectors) {
  int64_t c = cycle - LATENCY;
  expect_valid = 0;
  if (c >= 1 && decided(c)) {
    counting = 1;
    int status = expect_vector(c);
    counting = 0;
    if (status) return -1;
    expect_valid = 1;
  } else if (c >= 1 && record(c)->taken) {
    n_undecided++;
  }

  if (cycle < 1) return 0;

  if (out_valid != expect_valid) {
    snprintf(message, sizeof(message),
             "cycle %lld: mlse_out.valid expected %d seen %d (vector of ffe_in cycle %lld, taken "
             "%d/%d/%d, last rst_n low %lld)",
             (long long)cycle, expect_valid, out_valid, (long long)c,
             c >= 1 ? record(c - 1)->taken : 0, c >= 0 ? record(c)->taken : 0,
             c >= -1 ? record(c + 1)->taken : 0, (long long)last_reset);
    return -1;
  }
  // mlse is only defined while valid
  if (expect_valid && !out_mlse) {
    snprintf(message, sizeof(message), "cycle %lld: mlse_out.mlse expected 1 seen 0",
             (long long)cycle);
    return -1;
  }
  for (int p = 0; p < lanes; p++) {
    if (get_bits(out_y, Y_BITS * p, Y_BITS) != 0) {
      snprintf(message, sizeof(message), "cycle %lld: mlse_out.y position %d is %u, expected 0",
               (long long)cycle, p, get_bits(out_y, Y_BITS * p, Y_BITS));
      return -1;
    }
    int sym = (int)get_bits(out_sym, 2 * p, 2);
    int rel = (int)get_bits(out_rel, p, 1);
    int want_sym = expect_valid ? expect_sym[p] : 0;
    int want_rel = expect_valid ? expect_rel[p] : 0;
    if (sym != want_sym || rel != want_rel) {
      cycle_record_t *r = expect_valid ? record(c) : NULL;
      snprintf(message, sizeof(message),
               "cycle %lld: mlse_out position %d (block %d step %d) of the vector of ffe_in cycle "
               "%lld: expected sym %d rel %d, seen sym %d rel %d%s",
               (long long)cycle, p, p / BLOCK, p % BLOCK + WARMUP, (long long)c, want_sym,
               want_rel, sym, rel, expect_valid ? "" : " while not valid");
      if (r) print_block(c, p / BLOCK);
      return -1;
    }
  }
  if (expect_valid) n_outputs++;
  else n_idle_checks++;

  if (counters_known) {
    n_counter_checks++;
    if (merges != (uint32_t)merges_count || vectors != (uint32_t)vectors_count) {
      snprintf(message, sizeof(message),
               "cycle %lld: counters expected merges %llu vectors %llu, seen merges %u vectors %u",
               (long long)cycle, (unsigned long long)merges_count,
               (unsigned long long)vectors_count, merges, vectors);
      return -1;
    }
  }
  return 0;
}

// -----------------------------------------------------------------------------
// Report and coverage floors
// -----------------------------------------------------------------------------
static int report(void) {
  printf("mlse8: %lld cycles, %d lanes, %ld vectors decided, %ld blocks, %ld idle cycles, "
         "%ld counter checks, %ld taken but undecided\n",
         (long long)cycle, lanes, cover.vectors, cover.blocks, n_idle_checks, n_counter_checks,
         n_undecided);
  printf("mlse8: ties %ld in the tree, %ld on decided paths, %ld four-way, %ld at the best state\n",
         cover.acs_ties, cover.path_ties, cover.full_ties, cover.best_ties);
  printf("mlse8: saturations %ld of |y - T|, %ld of bm, %ld metric wraps, %ld merge events\n",
         cover.diff_saturated, cover.bm_saturated, cover.wraps, cover.merges);
  printf("mlse8: margins at threshold %ld, one below %ld, vectors with MARGIN 0 %ld, 1 %ld, "
         "2047 %ld\n",
         cover.margin_at, cover.margin_below, cover.margin_zero, cover.margin_one,
         cover.margin_full);
  printf("mlse8: vectors by SHIFT");
  for (int s = 0; s < SHIFT_COUNT; s++) printf(" %ld", cover.shift_used[s]);
  printf("\nmlse8: y on a level %ld, y at full scale %ld, noiseless vectors checked %ld, "
         "noiseless blocks left out as events %ld\n",
         cover.y_on_level, cover.y_full_scale, cover.clean_checked, cover.clean_events);
  printf("mlse8: enable gaps of 1/2/3/more %ld/%ld/%ld/%ld, valid gaps %ld/%ld/%ld/%ld\n",
         n_enable_gaps[0], n_enable_gaps[1], n_enable_gaps[2], n_enable_gaps[3],
         n_valid_gaps[0], n_valid_gaps[1], n_valid_gaps[2], n_valid_gaps[3]);
  printf("mlse8: resets %ld of one cycle, %ld longer, %ld with vectors in flight, clears %ld, "
         "%ld on an increment\n",
         n_resets_short, n_resets_long, n_resets_in_flight, n_clears, n_clears_on_increment);
  printf("mlse8: %ld blocks with a metric spread above BMmax, %ld with a candidate difference "
         "past 4095, %ld profile vectors, %ld saturated vectors, %ld directed saturated blocks\n",
         cover.wide_spread, cover.narrow_wrap, cover.profile_vectors, cover.saturated_vectors,
         cover.directed_blocks);
  printf("mlse8: %ld table changes, %ld setting changes, phases started %d:", n_table_changes,
         n_cfg_changes, phases_started);
  for (int k = 0; k < PHASE_KINDS; k++) printf(" %s %ld", phase_names[k], phase_cycles[k]);
  printf("\n");

  struct {
    const char *name;
    long        seen;
  } floors[] = {
      {"tree ties", cover.acs_ties},
      {"ties on decided paths", cover.path_ties},
      {"four-way ties", cover.full_ties},
      {"best-state ties", cover.best_ties},
      {"|y - T| saturations", cover.diff_saturated},
      {"bm saturations", cover.bm_saturated},
      {"metric wraps", cover.wraps},
      {"merge events", cover.merges},
      {"margins at threshold", cover.margin_at},
      {"margins one below", cover.margin_below},
      {"MARGIN 0", cover.margin_zero},
      {"MARGIN 1", cover.margin_one},
      {"MARGIN 2047", cover.margin_full},
      {"SHIFT 0", cover.shift_used[0]},
      {"SHIFT 1", cover.shift_used[1]},
      {"SHIFT 2", cover.shift_used[2]},
      {"SHIFT 3", cover.shift_used[3]},
      {"SHIFT 4", cover.shift_used[4]},
      {"SHIFT 5", cover.shift_used[5]},
      {"SHIFT 6", cover.shift_used[6]},
      {"SHIFT 7", cover.shift_used[7]},
      {"y on a level", cover.y_on_level},
      {"y at full scale", cover.y_full_scale},
      {"noiseless vectors", cover.clean_checked},
      {"enable gaps of 1", n_enable_gaps[0]},
      {"enable gaps of 2", n_enable_gaps[1]},
      {"enable gaps of 3", n_enable_gaps[2]},
      {"longer enable gaps", n_enable_gaps[3]},
      {"valid gaps of 1", n_valid_gaps[0]},
      {"valid gaps of 2", n_valid_gaps[1]},
      {"valid gaps of 3", n_valid_gaps[2]},
      {"longer valid gaps", n_valid_gaps[3]},
      {"one-cycle resets", n_resets_short},
      {"longer resets", n_resets_long},
      {"resets with vectors in flight", n_resets_in_flight},
      {"clears on an increment", n_clears_on_increment},
      {"idle cycles", n_idle_checks},
      {"undecided vectors", n_undecided},
      {"metric spreads above BMmax", cover.wide_spread},
      {"candidate differences past 4095", cover.narrow_wrap},
      {"profile vectors", cover.profile_vectors},
      {"saturated vectors", cover.saturated_vectors},
      {"directed saturated blocks", cover.directed_blocks},
  };
  for (size_t k = 0; k < sizeof(floors) / sizeof(floors[0]); k++)
    if (floors[k].seen == 0) {
      snprintf(message, sizeof(message), "coverage: no %s in %lld cycles", floors[k].name,
               (long long)cycle);
      return -1;
    }
  for (int k = 0; k < PHASE_KINDS; k++)
    if (phase_cycles[k] == 0) {
      snprintf(message, sizeof(message), "coverage: phase %s never ran", phase_names[k]);
      return -1;
    }
  return 1;
}

// -----------------------------------------------------------------------------
// Exported functions
// -----------------------------------------------------------------------------
#ifdef __cplusplus
extern "C" {
#endif

int mlse8_dpi_init(int seed, int width, int total) {
  if (width < BLOCK || width > LANES_MAX || width % BLOCK) return -1;
  lanes = width;
  blocks = width / BLOCK;
  cycles_total = total;
  rng = 0x9E3779B97F4A7C15ull ^ (uint64_t)(uint32_t)seed * 0x2545F4914F6CDD1Dull;
  if (!rng) rng = 1;
  trace = getenv("MLSE8_DPI_TRACE") != NULL;
  memset(history, 0, sizeof(history));

  streams = (profile_stream_t *)calloc(PROFILES, sizeof(profile_stream_t));
  if (!streams) return -1;
  for (int profile = 0; profile < PROFILES; profile++)
    if (make_stream(profile, &streams[profile])) {
      snprintf(message, sizeof(message), "no profile stream %d, %s missing or unreadable", profile,
               POINTS_FILE);
      return -1;
    }
  return 0;
}

const char *mlse8_dpi_message(void) { return message; }

// One cycle: returns 0 to go on, 1 when done, -1 on a mismatch (see message)
int mlse8_dpi_cycle(svBit out_valid, svBit out_mlse, const svBitVecVal *out_y,
                   const svBitVecVal *out_sym, const svBitVecVal *out_rel, int merges,
                   int vectors, svBit *rst_n, svBit *valid, svBitVecVal *y,
                   svBitVecVal *table_y, int *margin, int *shift, svBit *enable,
                   svBit *clear) {
  cycle++;
  if (cycle >= cycles_total) return report();

  if (compare(out_valid, out_mlse, out_y, out_sym, out_rel, (uint32_t)merges,
              (uint32_t)vectors))
    return -1;

  cycle_record_t *r = record(cycle);
  stimulus(r);
  if (trace)
    printf("t %lld rst_n %d valid %d en %d clear %d shift %d margin %d out %d merges %d\n",
           (long long)cycle, r->rst_n, r->valid, r->enable, r->clear, r->cfg_in.shift,
           r->cfg_in.margin, expect_valid, expect_merges);
  clock_edge(r);

  clear_bits(y, lanes * Y_BITS);
  for (int p = 0; p < lanes; p++) put_bits(y, Y_BITS * p, Y_BITS, (uint32_t)r->y[p] & 0x3FF);
  clear_bits(table_y, ENTRIES * Y_BITS);
  for (int i = 0; i < ENTRIES; i++)
    put_bits(table_y, Y_BITS * i, Y_BITS, (uint32_t)r->table[i] & 0x3FF);
  *rst_n = (svBit)r->rst_n;
  *valid = (svBit)r->valid;
  *margin = r->cfg_in.margin;
  *shift = r->cfg_in.shift;
  *enable = (svBit)r->enable;
  *clear = (svBit)r->clear;
  return 0;
}

#ifdef __cplusplus
}
#endif
