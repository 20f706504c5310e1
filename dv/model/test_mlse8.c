// =============================================================================
// test_mlse8.c : self-test of the eight-state MLSE model
// =============================================================================
#include "dm_bt.h"
#include "dm_bt_mlse8.h"
#include "dm_chan.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define POINTS_FILE     "dv/tests/cases/snr_points_8.txt"
#define LANES           224
#define CURSOR          8
#define Y_MIN           (-512)
#define Y_MAX           511
#define LEVEL_LSB       64.0
#define PROFILE_SYMBOLS 1000000
#define LOW_SNR_SYMBOLS 500000
#define LOW_SNR_DB      3.0
#define RANDOM_STREAMS  24
#define RANDOM_SYMBOLS  20000
#define BM_MAX          2047
#define SATURATED_LEVEL 400
#define ENTRY_ROUNDS    20000
#define ENTRY_DRAWS     16

// Table bits of the saturated case: entry i is 400 where bit i is set and 0
// elsewhere, so with y at 0 and SHIFT 0 every branch metric is 0 or 2047.
// The pattern was found by a search for a block whose exact metrics reach
// the largest spread and candidate difference of the reduced trellis.
#define SATURATED_BITS  0xe16b6e7ff3b87cbdull

static int failures;
static int checks;

#define CHECK(cond, ...)                            \
  do {                                              \
    checks++;                                       \
    if (!(cond)) {                                  \
      failures++;                                   \
      printf("FAIL %s:%d: ", __FILE__, __LINE__);   \
      printf(__VA_ARGS__);                          \
      printf("\n");                                 \
    }                                               \
  } while (0)

static uint64_t rng = 0x243F6A8885A308D3ull;

static uint64_t next_u64(void) {
  rng ^= rng << 13;
  rng ^= rng >> 7;
  rng ^= rng << 17;
  return rng;
}

static int between(int low, int high) {
  return low + (int)(next_u64() % (uint64_t)(high - low + 1));
}

static int clamp_y(double value) {
  double r = floor(value + 0.5);
  return r < Y_MIN ? Y_MIN : r > Y_MAX ? Y_MAX : (int)r;
}

static void print_case(const int16_t *y, const int16_t *table, int shift) {
  printf("  SHIFT %d\n  table:", shift);
  for (int i = 0; i < DM_BT_MLSE8_ENTRIES; i++) printf(" %d", table[i]);
  printf("\n  y at steps 0..63:");
  for (int j = 0; j < DM_BT_MLSE8_STEPS; j++) printf(" %d", y[j]);
  printf("\n");
}

// -----------------------------------------------------------------------------
// Invariant
// -----------------------------------------------------------------------------
static void print_stats(const char *name, const dm_bt_mlse8_stats_t *s) {
  printf("%-28s blocks %7lld  merge %5lld  state %5lld  events %5lld  event differs %5lld  "
         "clean differs %lld  start test %lld, %lld missed\n",
         name, (long long)s->blocks, (long long)s->merge_events, (long long)s->state_events,
         (long long)s->events, (long long)s->event_differs, (long long)s->clean_differs,
         (long long)s->start_events, (long long)s->start_missed);
}

// First block of a stream that is no event and differs from the full-length run
static void print_first(const int16_t *y, int64_t n, const int16_t *table, int shift,
                        int64_t start) {
  uint8_t *full  = (uint8_t *)malloc((size_t)n);
  uint8_t  sym[DM_BT_MLSE8_BLOCK], rel[DM_BT_MLSE8_BLOCK];
  int      merge_event;
  dm_bt_mlse8_full(y, n, table, shift, full);
  dm_bt_mlse8_block(y + start, table, shift, 0, sym, rel, &merge_event);
  printf("  first block outside an event that differs starts at symbol %lld\n", (long long)start);
  print_case(y + start, table, shift);
  printf("  block decisions:");
  for (int i = 0; i < DM_BT_MLSE8_BLOCK; i++) printf(" %d", sym[i]);
  printf("\n  full-length run: ");
  for (int i = 0; i < DM_BT_MLSE8_BLOCK; i++) printf(" %d", full[start + DM_BT_MLSE8_WARMUP + i]);
  printf("\n");
  free(full);
}

static void invariant(const char *name, const int16_t *y, int64_t n, const int16_t *table,
                      int shift) {
  dm_bt_mlse8_stats_t s;
  dm_bt_mlse8_invariant(y, n, table, shift, &s);
  print_stats(name, &s);
  CHECK(s.blocks > 0, "%s: no block", name);
  CHECK(s.clean_differs == 0, "%s: %lld blocks outside an event differ from the full-length run",
        name, (long long)s.clean_differs);
  if (s.clean_differs) print_first(y, n, table, shift, s.first_clean_differs);
}

// -----------------------------------------------------------------------------
// Profile streams
// -----------------------------------------------------------------------------
// The MMSE design for the profile's target on the double-precision FFE
// output, scaled to 64 y LSB per level and rounded, with the design's table
// in the same units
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

static int profile_stream(int profile, double snr_db, double alpha, double beta, int64_t n,
                          int16_t *y, int16_t *table) {
  dm_chan_t *c = dm_chan_create(profile, 0, LANES);
  double     coef[DM_CHAN_TAPS], scale, levels[DM_BT_MLSE8_ENTRIES];
  if (!c) return -1;
  dm_chan_set_snr_db(c, snr_db);
  if (dm_chan_design_target2_real(c, CURSOR, alpha, beta, coef, &scale) ||
      dm_chan_design_levels64(c, CURSOR, coef, levels)) {
    dm_chan_free(c);
    return -1;
  }
  double factor = LEVEL_LSB / scale;
  for (int i = 0; i < DM_BT_MLSE8_ENTRIES; i++) table[i] = (int16_t)clamp_y(levels[i] * factor);

  int64_t vectors = n / LANES + 2;
  double *x = (double *)malloc((size_t)vectors * LANES * sizeof(double));
  int8_t  samples[LANES];
  for (int64_t v = 0; v < vectors; v++) {
    dm_chan_step(c, 0, NULL, samples);
    dm_chan_last_analog(c, x + v * LANES);
  }
  dm_chan_free(c);

  for (int64_t k = 0; k < n; k++) {
    double z = 0.0;
    for (int t = 0; t < DM_CHAN_TAPS; t++) {
      int64_t at = k + LANES + CURSOR - t;
      z += coef[t] * x[at];
    }
    y[k] = (int16_t)clamp_y(z * factor);
  }
  free(x);
  return 0;
}

static void test_profiles(void) {
  int16_t *y = (int16_t *)malloc(PROFILE_SYMBOLS * sizeof(int16_t));
  int16_t  table[DM_BT_MLSE8_ENTRIES];
  for (int profile = 0; profile < 3; profile++) {
    double snr, alpha, beta;
    char   name[64];
    int    found = read_point(profile, &snr, &alpha, &beta) == 0;
    CHECK(found, "no point for profile %d in %s", profile, POINTS_FILE);
    if (!found) continue;

    const double offsets[2]  = {0.0, -LOW_SNR_DB};
    const int64_t lengths[2] = {PROFILE_SYMBOLS, LOW_SNR_SYMBOLS};
    for (int run = 0; run < 2; run++) {
      int ok = profile_stream(profile, snr + offsets[run], alpha, beta, lengths[run], y, table) == 0;
      CHECK(ok, "profile %d: design failed", profile);
      if (!ok) continue;
      snprintf(name, sizeof(name), "%s at %.2f dB", dm_chan_profile_name(profile),
               snr + offsets[run]);
      invariant(name, y, lengths[run], table, 3);
    }
  }
  free(y);
}

// -----------------------------------------------------------------------------
// Random streams
// -----------------------------------------------------------------------------
static const int level_value[4] = {-3, -1, 1, 3};

static void random_table(int kind, int16_t *table) {
  int scale = between(30, 110);
  int alpha = between(0, 230);
  int beta  = between(-60, 150);
  for (int i = 0; i < DM_BT_MLSE8_ENTRIES; i++) {
    if (kind == 0) {
      table[i] = (int16_t)between(Y_MIN, Y_MAX);
      continue;
    }
    int a = level_value[i >> 4], previous = level_value[(i >> 2) & 3], before = level_value[i & 3];
    table[i] = (int16_t)clamp_y(scale * (256.0 * a + alpha * previous + beta * before) / 256.0 +
                                between(-6, 6));
  }
}

static void test_random(void) {
  int16_t y[RANDOM_SYMBOLS];
  int16_t table[DM_BT_MLSE8_ENTRIES];
  for (int kind = 0; kind < 2; kind++) {
    dm_bt_mlse8_stats_t total;
    memset(&total, 0, sizeof(total));
    for (int stream = 0; stream < RANDOM_STREAMS; stream++) {
      int shift = between(0, 7);
      int noise = between(5, 90);
      int a[3]  = {0, 0, 0};
      random_table(kind, table);
      for (int k = 0; k < RANDOM_SYMBOLS; k++) {
        a[2] = a[1];
        a[1] = a[0];
        a[0] = between(0, 3);
        y[k] = kind == 0 ? (int16_t)between(Y_MIN, Y_MAX)
                         : (int16_t)clamp_y(table[16 * a[0] + 4 * a[1] + a[2]] +
                                            between(-noise, noise));
      }

      dm_bt_mlse8_stats_t s;
      dm_bt_mlse8_invariant(y, RANDOM_SYMBOLS, table, shift, &s);
      total.blocks += s.blocks;
      total.merge_events += s.merge_events;
      total.state_events += s.state_events;
      total.start_events += s.start_events;
      total.start_missed += s.start_missed;
      total.events += s.events;
      total.event_differs += s.event_differs;
      total.clean_differs += s.clean_differs;
      if (s.clean_differs && total.clean_differs == s.clean_differs) {
        printf("%s stream %d:\n", kind ? "PAM-like" : "uniform", stream);
        print_first(y, RANDOM_SYMBOLS, table, shift, s.first_clean_differs);
      }
    }
    print_stats(kind ? "random PAM-like tables" : "random uniform y and table", &total);
    CHECK(total.clean_differs == 0,
          "%s: %lld of %lld blocks outside an event differ from the full-length run",
          kind ? "random PAM-like tables" : "random uniform y and table",
          (long long)total.clean_differs, (long long)total.blocks);
  }
}

// -----------------------------------------------------------------------------
// Random entry states
// -----------------------------------------------------------------------------
// Any metrics within the spread and any survivor bits may enter a block. The
// start test is not exact for them, and the entries that it misjudges are
// counted for the datasheet.
static void test_entry_states(void) {
  int16_t y[DM_BT_MLSE8_STEPS];
  int16_t table[DM_BT_MLSE8_ENTRIES];
  long    blocks = 0, clean = 0, missed = 0;
  for (int round = 0; round < ENTRY_ROUNDS; round++) {
    int kind  = round & 1;
    int shift = between(0, 7);
    int noise = between(5, 90);
    int a[3]  = {0, 0, 0};
    random_table(kind, table);
    for (int k = 0; k < DM_BT_MLSE8_STEPS; k++) {
      a[2] = a[1];
      a[1] = a[0];
      a[0] = between(0, 3);
      y[k] = kind == 0 ? (int16_t)between(Y_MIN, Y_MAX)
                       : (int16_t)clamp_y(table[16 * a[0] + 4 * a[1] + a[2]] + between(-noise, noise));
    }
    blocks++;
    if (dm_bt_mlse8_deficit(y, table, shift) & DM_BT_MLSE8_START_EVENT) continue;
    clean++;
    for (int draw = 0; draw < ENTRY_DRAWS; draw++) {
      int     pm[DM_BT_MLSE8_STATES];
      uint8_t member = (uint8_t)between(0, 255);
      for (int s = 0; s < DM_BT_MLSE8_STATES; s++) pm[s] = between(0, 2 * BM_MAX);
      if (!dm_bt_mlse8_from(y, table, shift, pm, member)) missed++;
    }
  }
  printf("random entry states: %ld blocks, %ld without a start event, %ld of %ld entries "
         "reach another state\n", blocks, clean, missed, clean * ENTRY_DRAWS);
  CHECK(clean > 0, "random entry states: every block is a start event");
}

// -----------------------------------------------------------------------------
// Noiseless streams
// -----------------------------------------------------------------------------
// With every table entry distinct the sent path is the only one of metric 0,
// so the block and the full-length run both return the sent symbols.
static void test_noiseless(void) {
  int16_t table[DM_BT_MLSE8_ENTRIES];
  int16_t y[4 * DM_BT_MLSE8_STEPS];
  uint8_t sent[4 * DM_BT_MLSE8_STEPS], full[4 * DM_BT_MLSE8_STEPS];
  int     wrong_full = 0, wrong_block = 0;
  for (int round = 0; round < 200; round++) {
    for (int i = 0; i < DM_BT_MLSE8_ENTRIES; i++) {
      int fresh;
      do {
        fresh = 1;
        table[i] = (int16_t)between(-400, 400);
        for (int k = 0; k < i; k++) fresh &= table[k] != table[i];
      } while (!fresh);
    }
    int a[3] = {0, 0, 0};
    for (int k = 0; k < 4 * DM_BT_MLSE8_STEPS; k++) {
      a[2] = a[1];
      a[1] = a[0];
      a[0] = between(0, 3);
      sent[k] = (uint8_t)a[0];
      y[k] = table[16 * a[0] + 4 * a[1] + a[2]];
    }
    // the sent stream starts from symbols 0 before it, as the trellis does
    y[0] = table[16 * sent[0]];
    y[1] = table[16 * sent[1] + 4 * sent[0]];

    dm_bt_mlse8_full(y, 4 * DM_BT_MLSE8_STEPS, table, 0, full);
    wrong_full += memcmp(full, sent, sizeof(sent)) != 0;

    uint8_t sym[DM_BT_MLSE8_BLOCK], rel[DM_BT_MLSE8_BLOCK];
    int     merge_event;
    dm_bt_mlse8_block(y, table, 0, 0, sym, rel, &merge_event);
    wrong_block += memcmp(sym, sent + DM_BT_MLSE8_WARMUP, DM_BT_MLSE8_BLOCK) != 0;
  }
  CHECK(wrong_full == 0, "noiseless: %d full-length runs differ from the sent symbols", wrong_full);
  CHECK(wrong_block == 0, "noiseless: %d blocks differ from the sent symbols", wrong_block);
}

// -----------------------------------------------------------------------------
// Saturated branch metrics
// -----------------------------------------------------------------------------
// At the four-state width of 13 bits a candidate difference of 3 BMmax
// wraps, the modulo compare keeps the worse survivor and the block leaves
// the full-length run. At 14 bits every compare is exact.
static void test_saturated(void) {
  int16_t table[DM_BT_MLSE8_ENTRIES];
  int16_t y[DM_BT_MLSE8_STEPS];
  uint8_t full[DM_BT_MLSE8_STEPS];
  for (int i = 0; i < DM_BT_MLSE8_ENTRIES; i++)
    table[i] = (int16_t)((SATURATED_BITS >> i & 1) ? SATURATED_LEVEL : 0);
  memset(y, 0, sizeof(y));
  for (int i = 0; i < DM_BT_MLSE8_ENTRIES; i++) {
    int bm = dm_bt_mlse_bm(0, table[i], 0);
    CHECK(bm == 0 || bm == BM_MAX, "saturated case: entry %d has metric %d", i, bm);
  }
  dm_bt_mlse8_full(y, DM_BT_MLSE8_STEPS, table, 0, full);

  const int widths[2] = {13, DM_BT_MLSE8_PM_BITS};
  for (int w = 0; w < 2; w++) {
    dm_bt_mlse8_run_t run;
    uint8_t           sym[DM_BT_MLSE8_BLOCK], rel[DM_BT_MLSE8_BLOCK];
    dm_bt_mlse8_acs(y, table, 0, 0, widths[w], &run);
    dm_bt_mlse8_decide(&run, sym, rel);
    int differs = memcmp(sym, full + DM_BT_MLSE8_WARMUP, DM_BT_MLSE8_BLOCK) != 0;
    printf("saturated case at M = %d: spread %d, largest candidate difference %d, %d wrong "
           "compares, block %s the full-length run\n",
           widths[w], run.spread, run.gap, run.mismatches, differs ? "differs from" : "equals");
    CHECK(run.spread == 2 * BM_MAX, "saturated case: spread %d", run.spread);
    CHECK(run.gap == 3 * BM_MAX, "saturated case: candidate difference %d", run.gap);
    if (widths[w] == DM_BT_MLSE8_PM_BITS) {
      CHECK(run.mismatches == 0 && !differs, "saturated case fails at M = %d", widths[w]);
    } else {
      CHECK(run.mismatches > 0 && differs, "saturated case passes at M = %d", widths[w]);
    }
  }
  if (failures) print_case(y, table, 0);
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(void) {
  test_noiseless();
  test_saturated();
  test_profiles();
  test_random();
  test_entry_states();
  if (failures) {
    printf("%d checks failed\nTEST FAILED\n", failures);
    return 1;
  }
  printf("%d checks\nTEST PASSED\n", checks);
  return 0;
}
