// =============================================================================
// dm_bt_mlse.c : MLSE kernels and full-length Viterbi reference
// =============================================================================
#include "dm_bt_int.h"

#include <stdlib.h>
#include <string.h>

#define PM_MOD      8192
#define PM_MASK     (PM_MOD - 1)
#define DIFF_MAX    127
#define BM_MAX      2047
#define STATES      4
#define STEPS       64
#define WARMUP      16
#define BLOCK       32
#define MERGE_STEP  47

// -----------------------------------------------------------------------------
// Branch metric and comparisons
// -----------------------------------------------------------------------------
int dm_bt_mlse_bm(int y, int level, int shift) {
  int diff = abs(y - level);
  if (diff > DIFF_MAX) diff = DIFF_MAX;
  int bm = (diff * diff) >> shift;
  return bm > BM_MAX ? BM_MAX : bm;
}

static int pm_signed(int value) {
  value &= PM_MASK;
  return value >= PM_MOD / 2 ? value - PM_MOD : value;
}

static int pm_le(int x, int y) { return pm_signed(x - y) <= 0; }

static int tree_mod(const int *c) {
  int w01 = pm_le(c[0], c[1]) ? 0 : 1;
  int w23 = pm_le(c[2], c[3]) ? 2 : 3;
  return pm_le(c[w01], c[w23]) ? w01 : w23;
}

static int tree_exact(const int64_t *c) {
  int w01 = c[0] <= c[1] ? 0 : 1;
  int w23 = c[2] <= c[3] ? 2 : 3;
  return c[w01] <= c[w23] ? w01 : w23;
}

static void branch_metrics(int y, const int16_t table[16], int shift, int bm[STATES][STATES]) {
  for (int a = 0; a < STATES; a++)
    for (int prev = 0; prev < STATES; prev++)
      bm[a][prev] = dm_bt_mlse_bm(y, table[4 * a + prev], shift);
}

// -----------------------------------------------------------------------------
// One block of 64 steps
// -----------------------------------------------------------------------------
// decision[j] packs the winner of state a in bits 2a+1:2a, low[j] the
// low-margin bit of state a in bit a.
typedef struct {
  uint8_t decision[STEPS];
  uint8_t low[STEPS];
  int     pm[STATES];
} block_run_t;

static void block_acs(const int16_t y[STEPS], const int16_t table[16], int shift, int margin,
                      block_run_t *run) {
  int pm[STATES] = {0, 0, 0, 0};
  for (int j = 0; j < STEPS; j++) {
    int bm[STATES][STATES];
    int next[STATES];
    branch_metrics(y[j], table, shift, bm);
    run->decision[j] = 0;
    run->low[j] = 0;
    for (int a = 0; a < STATES; a++) {
      int c[STATES];
      for (int prev = 0; prev < STATES; prev++) c[prev] = (pm[prev] + bm[a][prev]) & PM_MASK;
      int win = tree_mod(c);
      next[a] = c[win];
      run->decision[j] |= (uint8_t)(win << (2 * a));
      for (int x = 0; x < STATES; x++)
        if (x != win && pm_signed(c[x] - c[win] - margin) < 0) run->low[j] |= (uint8_t)(1 << a);
    }
    memcpy(pm, next, sizeof(pm));
  }
  memcpy(run->pm, pm, sizeof(pm));
}

static int trace_to(const block_run_t *run, int state, int step) {
  for (int j = STEPS - 1; j > step; j--) state = run->decision[j] >> (2 * state) & 3;
  return state;
}

static int merge_failed(const block_run_t *run) {
  int first = trace_to(run, 0, MERGE_STEP);
  for (int s = 1; s < STATES; s++)
    if (trace_to(run, s, MERGE_STEP) != first) return 1;
  return 0;
}

void dm_bt_mlse_block(const int16_t y[64], const int16_t table[16], int shift, int margin,
                      uint8_t sym[32], uint8_t rel[32], int *merge_event) {
  block_run_t run;
  block_acs(y, table, shift, margin, &run);

  // traceback from the best end state
  int state = tree_mod(run.pm);
  for (int j = STEPS - 1; j >= WARMUP; j--) {
    if (j < WARMUP + BLOCK) {
      sym[j - WARMUP] = (uint8_t)state;
      rel[j - WARMUP] = (uint8_t)!(run.low[j] >> state & 1);
    }
    state = run.decision[j] >> (2 * state) & 3;
  }
  if (merge_event) *merge_event = merge_failed(&run);
}

// -----------------------------------------------------------------------------
// Overlap-deficit test
// -----------------------------------------------------------------------------
// Chains with one start state each run through the warm-up on exact metrics.
// The trellis is fully connected, so every metric is finite after step 0.
int dm_bt_mlse_deficit(const int16_t y[64], const int16_t table[16], int shift) {
  block_run_t run;
  block_acs(y, table, shift, 0, &run);
  if (merge_failed(&run)) return 1;

  int64_t metric[STATES][STATES];
  for (int start = 0; start < STATES; start++) {
    int64_t pm[STATES];
    for (int j = 0; j < WARMUP; j++) {
      int bm[STATES][STATES];
      int64_t next[STATES];
      branch_metrics(y[j], table, shift, bm);
      for (int a = 0; a < STATES; a++) {
        if (j == 0) {
          next[a] = bm[a][start];
          continue;
        }
        int64_t c[STATES];
        for (int prev = 0; prev < STATES; prev++) c[prev] = pm[prev] + bm[a][prev];
        next[a] = c[tree_exact(c)];
      }
      memcpy(pm, next, sizeof(pm));
    }
    memcpy(metric[start], pm, sizeof(pm));
  }

  for (int start = 1; start < STATES; start++) {
    int64_t offset = metric[start][0] - metric[0][0];
    for (int s = 1; s < STATES; s++)
      if (metric[start][s] - metric[0][s] != offset) return 1;
  }
  return 0;
}

// -----------------------------------------------------------------------------
// Full-length Viterbi
// -----------------------------------------------------------------------------
// Metrics are exact. Subtracting the smallest metric after every step keeps
// them small and leaves every comparison unchanged.
void dm_bt_viterbi(const int16_t *y, int64_t n, const int16_t table[16], int shift,
                   uint8_t *sym) {
  if (n <= 0) return;
  uint8_t *decision = (uint8_t *)malloc((size_t)n);
  if (!decision) abort();
  int64_t pm[STATES] = {0, 0, 0, 0};

  for (int64_t k = 0; k < n; k++) {
    int bm[STATES][STATES];
    int64_t next[STATES];
    branch_metrics(y[k], table, shift, bm);
    decision[k] = 0;
    for (int a = 0; a < STATES; a++) {
      int64_t c[STATES];
      for (int prev = 0; prev < STATES; prev++) c[prev] = pm[prev] + bm[a][prev];
      int win = tree_exact(c);
      next[a] = c[win];
      decision[k] |= (uint8_t)(win << (2 * a));
    }
    int64_t low = next[0];
    for (int a = 1; a < STATES; a++)
      if (next[a] < low) low = next[a];
    for (int a = 0; a < STATES; a++) pm[a] = next[a] - low;
  }

  int state = tree_exact(pm);
  for (int64_t k = n - 1; k >= 0; k--) {
    sym[k] = (uint8_t)state;
    state = decision[k] >> (2 * state) & 3;
  }
  free(decision);
}
