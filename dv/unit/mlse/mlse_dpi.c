// =============================================================================
// mlse_dpi.c : MLSE unit reference, stimulus and comparison
// =============================================================================
#include "svdpi.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define Y_BITS         10
#define Y_MIN          (-512)
#define Y_MAX          511
#define ENTRIES        16
#define STATES         4
#define BLOCK          32
#define WARMUP         16
#define STEPS          64
#define LAST_DECIDED   (WARMUP + BLOCK - 1)
#define PM_MOD         8192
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

typedef struct {
  int shift;
  int margin;
} setting_t;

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
} mlse_coverage_t;

static mlse_coverage_t cover;
static int             counting;

static long n_outputs, n_idle_checks, n_counter_checks, n_resets_short, n_resets_long,
            n_resets_in_flight, n_clears, n_clears_on_increment, n_enable_gaps[4],
            n_valid_gaps[4], n_cfg_changes, n_table_changes, n_undecided;

// -----------------------------------------------------------------------------
// Block Viterbi
// -----------------------------------------------------------------------------
static int wrap(int value) { return value & (PM_MOD - 1); }

static int as_signed(int value) {
  value = wrap(value);
  return value >= PM_MOD / 2 ? value - PM_MOD : value;
}

static int at_most(int left, int right) { return as_signed(left - right) <= 0; }

static int tree_select(const int *candidate) {
  int w01 = at_most(candidate[0], candidate[1]) ? 0 : 1;
  int w23 = at_most(candidate[2], candidate[3]) ? 2 : 3;
  return at_most(candidate[w01], candidate[w23]) ? w01 : w23;
}

static int branch_metric(int y, int level, int shift) {
  int diff = abs(y - level);
  if (diff > DIFF_MAX) {
    diff = DIFF_MAX;
    if (counting) cover.diff_saturated++;
  }
  int metric = (diff * diff) >> shift;
  if (metric > BM_MAX) {
    metric = BM_MAX;
    if (counting) cover.bm_saturated++;
  }
  return metric;
}

static char reference_error[256];

// Returns 0, or -1 when the unwrapped shadow run disagrees with the modulo run.
static int run_block(const int16_t *y, const int16_t *table, setting_t cfg,
                     block_result_t *result) {
  int     metric[STATES] = {0, 0, 0, 0};
  int64_t exact[STATES] = {0, 0, 0, 0};
  uint8_t decision[STEPS][STATES];
  uint8_t low[STEPS][STATES];
  uint8_t tie[STEPS][STATES];
  int     at_edge[STEPS][STATES];

  for (int j = 0; j < STEPS; j++) {
    int     next[STATES];
    int64_t next_exact[STATES];
    for (int a = 0; a < STATES; a++) {
      int     candidate[STATES];
      int64_t candidate_exact[STATES];
      for (int prev = 0; prev < STATES; prev++) {
        int bm = branch_metric(y[j], table[4 * a + prev], cfg.shift);
        candidate[prev] = wrap(metric[prev] + bm);
        candidate_exact[prev] = exact[prev] + bm;
      }
      int winner = tree_select(candidate);

      // unwrapped shadow with the same tree and tie rule
      int e01 = candidate_exact[0] <= candidate_exact[1] ? 0 : 1;
      int e23 = candidate_exact[2] <= candidate_exact[3] ? 2 : 3;
      int exact_winner = candidate_exact[e01] <= candidate_exact[e23] ? e01 : e23;
      if (exact_winner != winner ||
          (int)(candidate_exact[winner] & (PM_MOD - 1)) != candidate[winner]) {
        snprintf(reference_error, sizeof(reference_error),
                 "step %d state %d: modulo winner %d, exact winner %d", j, a, winner,
                 exact_winner);
        return -1;
      }

      int is_low = 0, is_tie = 0, edge = 0;
      for (int x = 0; x < STATES; x++) {
        if (x == winner) continue;
        if (as_signed(candidate[x] - candidate[winner] - cfg.margin) < 0) is_low = 1;
        int64_t gap = candidate_exact[x] - candidate_exact[winner];
        if (gap < 0) {
          snprintf(reference_error, sizeof(reference_error),
                   "step %d state %d: winner %d is not the minimum", j, a, winner);
          return -1;
        }
        if ((gap < cfg.margin) != (as_signed(candidate[x] - candidate[winner] - cfg.margin) < 0)) {
          snprintf(reference_error, sizeof(reference_error),
                   "step %d state %d: modulo margin test differs from the exact one", j, a);
          return -1;
        }
        if (gap == 0) is_tie = 1;
        if (cfg.margin > 0 && gap == cfg.margin) edge |= 1;
        if (cfg.margin > 0 && gap == cfg.margin - 1) edge |= 2;
      }
      if (counting) {
        if (candidate[0] == candidate[1]) cover.acs_ties++;
        if (candidate[2] == candidate[3]) cover.acs_ties++;
        if (candidate[0] == candidate[1] && candidate[1] == candidate[2] &&
            candidate[2] == candidate[3])
          cover.full_ties++;
        if (metric[winner] + (candidate_exact[winner] - exact[winner]) >= PM_MOD) cover.wraps++;
      }
      next[a] = candidate[winner];
      next_exact[a] = candidate_exact[winner];
      decision[j][a] = (uint8_t)winner;
      low[j][a] = (uint8_t)is_low;
      tie[j][a] = (uint8_t)is_tie;
      at_edge[j][a] = edge;
    }
    memcpy(metric, next, sizeof(metric));
    memcpy(exact, next_exact, sizeof(exact));
  }

  // best state and traceback
  int best = tree_select(metric);
  if (counting)
    for (int s = 0; s < STATES; s++)
      if (s != best && metric[s] == metric[best]) {
        cover.best_ties++;
        break;
      }
  int state = best;
  for (int j = STEPS - 1; j >= WARMUP; j--) {
    if (j <= LAST_DECIDED) {
      result->sym[j - WARMUP] = (uint8_t)state;
      result->rel[j - WARMUP] = (uint8_t)!low[j][state];
      if (counting) {
        cover.path_ties += tie[j][state];
        if (at_edge[j][state] & 1) cover.margin_at++;
        if (at_edge[j][state] & 2) cover.margin_below++;
      }
    }
    state = decision[j][state];
  }

  // merge check at the last decided step
  int reached[STATES];
  for (int s = 0; s < STATES; s++) {
    int trace = s;
    for (int j = STEPS - 1; j > LAST_DECIDED; j--) trace = decision[j][trace];
    reached[s] = trace;
  }
  result->merge_event = !(reached[0] == reached[1] && reached[1] == reached[2] &&
                          reached[2] == reached[3]);
  if (counting) cover.merges += result->merge_event;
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
        if ((i >> 2) != (k >> 2)) {
          int diff = abs(r->table[i] - r->table[k]);
          if (diff > DIFF_MAX) diff = DIFF_MAX;
          if (((diff * diff) >> r->cfg_used.shift) < 1) apart = 0;
        }
    if (apart) {
      cover.clean_checked++;
      for (int p = 0; p < lanes; p++)
        if (expect_sym[p] != r->sent[p]) {
          snprintf(message, sizeof(message),
                   "reference self-check, vector of cycle %lld position %d: noiseless symbol %d "
                   "decided as %d",
                   (long long)c, p, r->sent[p], expect_sym[p]);
          return -1;
        }
    }
  }
  return 0;
}

// -----------------------------------------------------------------------------
// Stimulus plan
// -----------------------------------------------------------------------------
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
  PHASE_KINDS
};

static const char *phase_names[PHASE_KINDS] = {
    "random", "clean", "noisy", "near", "full-scale", "ties",
    "sticky", "churn", "toggle", "reset", "clear"};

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
static int       enable_run, valid_run;

static const int lev[STATES] = {-3, -1, 1, 3};

static void table_pam(void) {
  int scale = between(30, 120);
  int alpha = below(4) ? between(0, 80) : 0;
  int skew = below(3) ? between(-12, 12) : 0;
  for (int a = 0; a < STATES; a++)
    for (int prev = 0; prev < STATES; prev++) {
      int value = (scale * (256 * lev[a] + alpha * lev[prev]) + 128) >> 8;
      if (a == 3) value -= skew;
      table_now[4 * a + prev] = (int16_t)clamp_y(value);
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
  int style = below(4);
  if (style == 0) {
    int value = between(-100, 100);
    for (int i = 0; i < ENTRIES; i++) table_now[i] = (int16_t)value;
  } else if (style == 1) {
    table_pam();
    for (int i = 0; i < ENTRIES / 2; i++) table_now[ENTRIES - 1 - i] = (int16_t)-table_now[i];
  } else if (style == 2) {
    table_pam();
    for (int k = 0; k < 4; k++) table_now[below(ENTRIES)] = table_now[below(ENTRIES)];
  } else {
    int pool[3] = {between(-60, 60), between(-60, 60), between(-60, 60)};
    for (int i = 0; i < ENTRIES; i++) table_now[i] = (int16_t)pool[below(3)];
  }
  table_apart = 0;
}

// Every state prefers to stay, so the four tracebacks do not meet
static void table_sticky(void) {
  int base = between(-40, 40);
  for (int a = 0; a < STATES; a++)
    for (int prev = 0; prev < STATES; prev++)
      table_now[4 * a + prev] =
          (int16_t)(a == prev ? base + between(-2, 2) : clamp_y(base + (below(2) ? 1 : -1) *
                                                                            between(60, 400)));
  table_apart = 0;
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
}

static void start_phase(void) {
  phase = phases_started < PHASE_KINDS ? phases_started : below(PHASE_KINDS);
  phases_started++;
  phase_until = cycle + between(400, 1600);
  noise = phase == PHASE_NOISY ? between(1, 40) : 0;
  new_table();
  new_cfg();
}

static int make_y(uint8_t *sent) {
  int a = below(STATES);
  int on_level = table_now[4 * a + last_symbol];
  int value;
  switch (phase) {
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
    case PHASE_STICKY: value = table_now[5 * below(STATES)] + between(-3, 3); break;
    default:
      switch (below(6)) {
        case 0: value = between(Y_MIN, Y_MAX); break;
        case 1: value = below(2) ? Y_MIN : Y_MAX; break;
        case 2: value = on_level + between(-2, 2); break;
        default: value = on_level + between(-30, 30); break;
      }
  }
  *sent = (uint8_t)a;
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
  printf("mlse: %lld cycles, %d lanes, %ld vectors decided, %ld blocks, %ld idle cycles, "
         "%ld counter checks, %ld taken but undecided\n",
         (long long)cycle, lanes, cover.vectors, cover.blocks, n_idle_checks, n_counter_checks,
         n_undecided);
  printf("mlse: ties %ld in the tree, %ld on decided paths, %ld four-way, %ld at the best state\n",
         cover.acs_ties, cover.path_ties, cover.full_ties, cover.best_ties);
  printf("mlse: saturations %ld of |y - T|, %ld of bm, %ld metric wraps, %ld merge events\n",
         cover.diff_saturated, cover.bm_saturated, cover.wraps, cover.merges);
  printf("mlse: margins at threshold %ld, one below %ld, vectors with MARGIN 0 %ld, 1 %ld, "
         "2047 %ld\n",
         cover.margin_at, cover.margin_below, cover.margin_zero, cover.margin_one,
         cover.margin_full);
  printf("mlse: vectors by SHIFT");
  for (int s = 0; s < SHIFT_COUNT; s++) printf(" %ld", cover.shift_used[s]);
  printf("\nmlse: y on a level %ld, y at full scale %ld, noiseless vectors checked %ld\n",
         cover.y_on_level, cover.y_full_scale, cover.clean_checked);
  printf("mlse: enable gaps of 1/2/3/more %ld/%ld/%ld/%ld, valid gaps %ld/%ld/%ld/%ld\n",
         n_enable_gaps[0], n_enable_gaps[1], n_enable_gaps[2], n_enable_gaps[3],
         n_valid_gaps[0], n_valid_gaps[1], n_valid_gaps[2], n_valid_gaps[3]);
  printf("mlse: resets %ld of one cycle, %ld longer, %ld with vectors in flight, clears %ld, "
         "%ld on an increment\n",
         n_resets_short, n_resets_long, n_resets_in_flight, n_clears, n_clears_on_increment);
  printf("mlse: %ld table changes, %ld setting changes, phases started %d:", n_table_changes,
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

int mlse_dpi_init(int seed, int width, int total) {
  if (width < BLOCK || width > LANES_MAX || width % BLOCK) return -1;
  lanes = width;
  blocks = width / BLOCK;
  cycles_total = total;
  rng = 0x9E3779B97F4A7C15ull ^ (uint64_t)(uint32_t)seed * 0x2545F4914F6CDD1Dull;
  if (!rng) rng = 1;
  trace = getenv("MLSE_DPI_TRACE") != NULL;
  memset(history, 0, sizeof(history));
  return 0;
}

const char *mlse_dpi_message(void) { return message; }

// One cycle: returns 0 to go on, 1 when done, -1 on a mismatch (see message)
int mlse_dpi_cycle(svBit out_valid, svBit out_mlse, const svBitVecVal *out_y,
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
