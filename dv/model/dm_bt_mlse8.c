// =============================================================================
// dm_bt_mlse8.c : eight-state MLSE trellis and full-length run
// =============================================================================
#include "dm_bt_mlse8.h"

#include <stdlib.h>
#include <string.h>

#include "dm_bt.h"

#define STATES    DM_BT_MLSE8_STATES
#define ENTRIES   DM_BT_MLSE8_ENTRIES
#define STEPS     DM_BT_MLSE8_STEPS
#define WARMUP    DM_BT_MLSE8_WARMUP
#define BLOCK     DM_BT_MLSE8_BLOCK
#define MERGE     DM_BT_MLSE8_MERGE

// -----------------------------------------------------------------------------
// Trellis structure
// -----------------------------------------------------------------------------
// New state s = 2a + u takes candidate k = 2m + t from p = 4m + 2u + t, with
// a' = 2m + u and a'' = 2 h[p] + t.
static int source_state(int s, int k) { return 4 * (k >> 1) + 2 * (s & 1) + (k & 1); }

static int entry(int s, int k, int member) {
  int a        = s >> 1;
  int previous = 2 * (k >> 1) + (s & 1);
  int before   = 2 * member + (k & 1);
  return 16 * a + 4 * previous + before;
}

static void branch_metrics(int y, const int16_t table[ENTRIES], int shift, int bm[ENTRIES]) {
  for (int i = 0; i < ENTRIES; i++) bm[i] = dm_bt_mlse_bm(y, table[i], shift);
}

typedef int window_bm_t[STEPS][ENTRIES];

static void window_metrics(const int16_t y[STEPS], const int16_t table[ENTRIES], int shift,
                           window_bm_t bm) {
  for (int j = 0; j < STEPS; j++) branch_metrics(y[j], table, shift, bm[j]);
}

// -----------------------------------------------------------------------------
// Comparisons
// -----------------------------------------------------------------------------
typedef struct {
  int mask;
  int half;
} width_t;

static int as_signed(width_t w, int value) {
  value &= w.mask;
  return value >= w.half ? value - 2 * w.half : value;
}

static int mod_le(width_t w, int x, int y) { return as_signed(w, x - y) <= 0; }

static int tree4_mod(width_t w, const int *c) {
  int w01 = mod_le(w, c[0], c[1]) ? 0 : 1;
  int w23 = mod_le(w, c[2], c[3]) ? 2 : 3;
  return mod_le(w, c[w01], c[w23]) ? w01 : w23;
}

static int tree8_mod(width_t w, const int *pm) {
  int left  = tree4_mod(w, pm);
  int right = 4 + tree4_mod(w, pm + 4);
  return mod_le(w, pm[left], pm[right]) ? left : right;
}

// Exact metrics, where an excluded entry loses every compare
static int exact_le(const int64_t *c, const uint8_t *valid, int x, int y) {
  if (!valid[x]) return 0;
  if (!valid[y]) return 1;
  return c[x] <= c[y];
}

static int tree4_exact(const int64_t *c, const uint8_t *valid) {
  int w01 = exact_le(c, valid, 0, 1) ? 0 : 1;
  int w23 = exact_le(c, valid, 2, 3) ? 2 : 3;
  return exact_le(c, valid, w01, w23) ? w01 : w23;
}

static int tree8_exact(const int64_t *pm, const uint8_t *valid) {
  int left  = tree4_exact(pm, valid);
  int right = 4 + tree4_exact(pm + 4, valid + 4);
  return exact_le(pm, valid, left, right) ? left : right;
}

// -----------------------------------------------------------------------------
// Exact step
// -----------------------------------------------------------------------------
typedef struct {
  int64_t pm[STATES];
  uint8_t valid[STATES];
  uint8_t member[STATES];
} exact_state_t;

static uint16_t exact_step(exact_state_t *e, const int bm[ENTRIES]) {
  exact_state_t next;
  uint16_t      decision = 0;
  for (int s = 0; s < STATES; s++) {
    int64_t c[4];
    uint8_t valid[4];
    for (int k = 0; k < 4; k++) {
      int p    = source_state(s, k);
      c[k]     = e->pm[p] + bm[entry(s, k, e->member[p])];
      valid[k] = e->valid[p];
    }
    int win = tree4_exact(c, valid);
    next.pm[s]     = c[win];
    next.valid[s]  = valid[win];
    next.member[s] = (uint8_t)(win >> 1);
    decision |= (uint16_t)(win << (2 * s));
  }

  // Subtracting the lowest metric leaves every comparison unchanged
  int64_t lowest = INT64_MAX;
  for (int s = 0; s < STATES; s++)
    if (next.valid[s] && next.pm[s] < lowest) lowest = next.pm[s];
  for (int s = 0; s < STATES; s++) next.pm[s] = next.valid[s] ? next.pm[s] - lowest : 0;
  *e = next;
  return decision;
}

static int trace_state(const uint16_t *decision, int state, int from, int to) {
  for (int j = from; j > to; j--) state = source_state(state, decision[j] >> (2 * state) & 3);
  return state;
}

// -----------------------------------------------------------------------------
// One block of 64 steps
// -----------------------------------------------------------------------------
static void acs(window_bm_t bm, int margin, int pm_bits, dm_bt_mlse8_run_t *run) {
  width_t w = {(1 << pm_bits) - 1, 1 << (pm_bits - 1)};
  int     pm[STATES];
  uint8_t member[STATES];
  int64_t exact[STATES];
  memset(pm, 0, sizeof(pm));
  memset(member, 0, sizeof(member));
  memset(exact, 0, sizeof(exact));
  memset(run, 0, sizeof(*run));

  for (int j = 0; j < STEPS; j++) {
    int     next[STATES];
    uint8_t next_member[STATES];
    int64_t next_exact[STATES];
    for (int s = 0; s < STATES; s++) {
      int     c[4];
      int64_t ce[4];
      for (int k = 0; k < 4; k++) {
        int p  = source_state(s, k);
        int b  = bm[j][entry(s, k, member[p])];
        c[k]   = (pm[p] + b) & w.mask;
        ce[k]  = exact[p] + b;
      }
      int win = tree4_mod(w, c);
      int low = 0;
      for (int x = 0; x < 4; x++)
        if (x != win && as_signed(w, c[x] - c[win] - margin) < 0) low = 1;

      // exact shadow of the same step
      int ewin = 0;
      for (int x = 1; x < 4; x++)
        if (ce[x] < ce[ewin]) ewin = x;
      int elow = 0;
      for (int x = 0; x < 4; x++) {
        int64_t difference = ce[x] - ce[ewin];
        if (difference > run->gap) run->gap = (int)difference;
        if (x == ewin) continue;
        if (difference < margin) elow = 1;
        if (difference == 0) run->tie[j] |= (uint8_t)(1 << s);
        if (margin > 0 && difference == margin) run->margin_at[j] |= (uint8_t)(1 << s);
        if (margin > 0 && difference == margin - 1) run->margin_below[j] |= (uint8_t)(1 << s);
      }
      if (ce[0] == ce[1] && ce[1] == ce[2] && ce[2] == ce[3]) run->full_ties++;
      if (pm[source_state(s, win)] + (ce[win] - exact[source_state(s, win)]) > w.mask) run->wraps++;
      if (ewin != win || low != elow || (int)(ce[ewin] & w.mask) != c[win]) run->mismatches++;

      next[s]        = c[win];
      next_member[s] = (uint8_t)(win >> 1);
      next_exact[s]  = ce[win];
      run->decision[j] |= (uint16_t)(win << (2 * s));
      run->low[j] |= (uint8_t)(low << s);
      run->member[j] |= (uint8_t)(next_member[s] << s);
    }
    memcpy(pm, next, sizeof(pm));
    memcpy(member, next_member, sizeof(member));
    memcpy(exact, next_exact, sizeof(exact));

    int64_t lowest = exact[0], highest = exact[0];
    for (int s = 1; s < STATES; s++) {
      if (exact[s] < lowest) lowest = exact[s];
      if (exact[s] > highest) highest = exact[s];
    }
    if (highest - lowest > run->spread) run->spread = (int)(highest - lowest);
  }
  memcpy(run->pm, pm, sizeof(pm));
  run->best = tree8_mod(w, pm);
  for (int s = 0; s < STATES; s++)
    if (s != run->best && pm[s] == pm[run->best]) run->best_tie = 1;
}

void dm_bt_mlse8_acs(const int16_t y[64], const int16_t table[64], int shift, int margin,
                     int pm_bits, dm_bt_mlse8_run_t *run) {
  window_bm_t bm;
  window_metrics(y, table, shift, bm);
  acs(bm, margin, pm_bits, run);
}

int dm_bt_mlse8_decide(const dm_bt_mlse8_run_t *run, uint8_t sym[32], uint8_t rel[32]) {
  int state = run->best;
  for (int j = STEPS - 1; j >= WARMUP; j--) {
    if (j <= MERGE) {
      sym[j - WARMUP] = (uint8_t)(state >> 1);
      rel[j - WARMUP] = (uint8_t)!(run->low[j] >> state & 1);
    }
    state = source_state(state, run->decision[j] >> (2 * state) & 3);
  }

  int first = trace_state(run->decision, 0, STEPS - 1, MERGE);
  for (int s = 1; s < STATES; s++)
    if (trace_state(run->decision, s, STEPS - 1, MERGE) != first) return 1;
  return 0;
}

void dm_bt_mlse8_block(const int16_t y[64], const int16_t table[64], int shift, int margin,
                       uint8_t sym[32], uint8_t rel[32], int *merge_event) {
  dm_bt_mlse8_run_t run;
  dm_bt_mlse8_acs(y, table, shift, margin, DM_BT_MLSE8_PM_BITS, &run);
  int merged_not = dm_bt_mlse8_decide(&run, sym, rel);
  if (merge_event) *merge_event = merged_not;
}

// -----------------------------------------------------------------------------
// Overlap-deficit test
// -----------------------------------------------------------------------------
// Two exact states are the same trellis state when they hold the same
// survivor bits and the same metrics after the lowest is subtracted, because
// every later decision depends on nothing else.
static int same_state(const exact_state_t *x, const exact_state_t *y) {
  for (int s = 0; s < STATES; s++)
    if (x->valid[s] != y->valid[s] || x->member[s] != y->member[s] || x->pm[s] != y->pm[s])
      return 0;
  return 1;
}

static void run_to(window_bm_t bm, exact_state_t *e, int last) {
  for (int j = 0; j <= last; j++) exact_step(e, bm[j]);
}

// The sixteen exact states that can enter a block alone, and the block's own
// zero start, run to the end of the warm-up. The block is no start event when
// all seventeen reach one trellis state there.
static int starts_converge(window_bm_t bm, exact_state_t *reached) {
  exact_state_t block;
  memset(&block, 0, sizeof(block));
  memset(block.valid, 1, sizeof(block.valid));
  run_to(bm, &block, WARMUP);
  if (reached) *reached = block;
  for (int r = 0; r < 2 * STATES; r++) {
    exact_state_t e;
    memset(&e, 0, sizeof(e));
    e.valid[r % STATES]  = 1;
    e.member[r % STATES] = (uint8_t)(r / STATES);
    run_to(bm, &e, WARMUP);
    if (!same_state(&e, &block)) return 0;
  }
  return 1;
}

static int deficit(window_bm_t bm, uint8_t sym[32], exact_state_t *reached) {
  dm_bt_mlse8_run_t run;
  uint8_t           rel[BLOCK];
  int               event = 0;
  acs(bm, 0, DM_BT_MLSE8_PM_BITS, &run);
  if (dm_bt_mlse8_decide(&run, sym, rel)) event |= DM_BT_MLSE8_MERGE_EVENT;
  if (!starts_converge(bm, reached)) event |= DM_BT_MLSE8_START_EVENT;
  return event;
}

int dm_bt_mlse8_deficit(const int16_t y[64], const int16_t table[64], int shift) {
  window_bm_t bm;
  uint8_t     sym[BLOCK];
  window_metrics(y, table, shift, bm);
  return deficit(bm, sym, NULL);
}

int dm_bt_mlse8_from(const int16_t y[64], const int16_t table[64], int shift, const int pm[8],
                     uint8_t member) {
  window_bm_t   bm;
  exact_state_t e, block;
  window_metrics(y, table, shift, bm);
  memset(&e, 0, sizeof(e));
  for (int s = 0; s < STATES; s++) {
    e.pm[s]     = pm[s];
    e.valid[s]  = 1;
    e.member[s] = (uint8_t)(member >> s & 1);
  }
  run_to(bm, &e, WARMUP);
  memset(&block, 0, sizeof(block));
  memset(block.valid, 1, sizeof(block.valid));
  run_to(bm, &block, WARMUP);
  return same_state(&e, &block);
}

// -----------------------------------------------------------------------------
// Full-length run
// -----------------------------------------------------------------------------
static void full_run(const int16_t *y, int64_t n, const int16_t table[64], int shift,
                     uint8_t *sym, exact_state_t *states) {
  if (n <= 0) return;
  uint16_t *decision = (uint16_t *)malloc((size_t)n * sizeof(uint16_t));
  if (!decision) abort();
  exact_state_t e;
  memset(&e, 0, sizeof(e));
  memset(e.valid, 1, sizeof(e.valid));

  for (int64_t k = 0; k < n; k++) {
    int bm[ENTRIES];
    branch_metrics(y[k], table, shift, bm);
    decision[k] = exact_step(&e, bm);
    if (states) states[k] = e;
  }

  int state = tree8_exact(e.pm, e.valid);
  for (int64_t k = n - 1; k >= 0; k--) {
    sym[k] = (uint8_t)(state >> 1);
    state  = source_state(state, decision[k] >> (2 * state) & 3);
  }
  free(decision);
}

void dm_bt_mlse8_full(const int16_t *y, int64_t n, const int16_t table[64], int shift,
                      uint8_t *sym) {
  full_run(y, n, table, shift, sym, NULL);
}

// -----------------------------------------------------------------------------
// Block invariant
// -----------------------------------------------------------------------------
void dm_bt_mlse8_invariant(const int16_t *y, int64_t n, const int16_t table[64], int shift,
                           dm_bt_mlse8_stats_t *stats) {
  memset(stats, 0, sizeof(*stats));
  stats->first_clean_differs = -1;
  if (n < STEPS) return;
  uint8_t       *full   = (uint8_t *)malloc((size_t)n);
  exact_state_t *states = (exact_state_t *)malloc((size_t)n * sizeof(exact_state_t));
  if (!full || !states) abort();
  full_run(y, n, table, shift, full, states);

  static window_bm_t bm;
  for (int64_t start = 0; start + STEPS <= n; start += BLOCK) {
    uint8_t       sym[BLOCK];
    exact_state_t reached;
    window_metrics(y + start, table, shift, bm);
    int predicted = deficit(bm, sym, &reached);
    int event     = predicted & DM_BT_MLSE8_MERGE_EVENT;
    if (!same_state(&reached, &states[start + WARMUP])) event |= DM_BT_MLSE8_STATE_EVENT;

    int differ = 0;
    for (int i = 0; i < BLOCK; i++) differ += sym[i] != full[start + WARMUP + i];
    stats->blocks++;
    if (event & DM_BT_MLSE8_MERGE_EVENT) stats->merge_events++;
    if (event & DM_BT_MLSE8_STATE_EVENT) stats->state_events++;
    if (predicted & DM_BT_MLSE8_START_EVENT) stats->start_events++;
    if ((event & DM_BT_MLSE8_STATE_EVENT) && !(predicted & DM_BT_MLSE8_START_EVENT))
      stats->start_missed++;
    if (event) {
      stats->events++;
      if (differ) stats->event_differs++;
    } else if (differ) {
      if (!stats->clean_differs) stats->first_clean_differs = start;
      stats->clean_differs++;
      stats->symbols_differ += differ;
    }
  }
  free(states);
  free(full);
}
