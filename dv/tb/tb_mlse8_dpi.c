// =============================================================================
// tb_mlse8_dpi.c : eight-state block invariant on the lane's late tap
// =============================================================================
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "dm_bt_mlse8.h"

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Trellis of the datasheet
// -----------------------------------------------------------------------------
// State s = 2a + u, candidate k = 2m + t from state p = 4m + 2u + t, with
// a' = 2m + u and a'' = 2 h[p] + t. Metrics are exact and kept less their
// lowest, which changes no comparison.
#define STATES   8
#define ENTRIES  64
#define STEPS    64
#define WARMUP   16
#define BLOCK    32
#define MERGE    47
#define Y_BITS   10
#define DIST_MAX 127
#define BM_MAX   2047

typedef struct {
  int64_t pm[STATES];
  uint8_t member[STATES];
} trellis_t;

static int source_state(int s, int k) { return 4 * (k >> 1) + 2 * (s & 1) + (k & 1); }

static int branch_metric(int y, int level, int shift) {
  int distance = y > level ? y - level : level - y;
  if (distance > DIST_MAX) distance = DIST_MAX;
  int metric = (distance * distance) >> shift;
  return metric > BM_MAX ? BM_MAX : metric;
}

static int tree4(const int64_t *c) {
  int w01 = c[0] <= c[1] ? 0 : 1;
  int w23 = c[2] <= c[3] ? 2 : 3;
  return c[w01] <= c[w23] ? w01 : w23;
}

static int best_state(const trellis_t *t) {
  int left  = tree4(t->pm);
  int right = 4 + tree4(t->pm + 4);
  return t->pm[left] <= t->pm[right] ? left : right;
}

// One symbol. Returns the decisions, winner k of state s in bits 2s+1:2s.
static uint16_t trellis_step(trellis_t *t, int y, const int16_t *table, int shift) {
  trellis_t next;
  uint16_t  decision = 0;
  for (int s = 0; s < STATES; s++) {
    int64_t c[4];
    for (int k = 0; k < 4; k++) {
      int p      = source_state(s, k);
      int before = 2 * t->member[p] + (k & 1);
      int index  = 16 * (s >> 1) + 4 * (2 * (k >> 1) + (s & 1)) + before;
      c[k]       = t->pm[p] + branch_metric(y, table[index], shift);
    }
    int win        = tree4(c);
    next.pm[s]     = c[win];
    next.member[s] = (uint8_t)(win >> 1);
    decision |= (uint16_t)(win << (2 * s));
  }
  int64_t lowest = next.pm[0];
  for (int s = 1; s < STATES; s++)
    if (next.pm[s] < lowest) lowest = next.pm[s];
  for (int s = 0; s < STATES; s++) next.pm[s] -= lowest;
  *t = next;
  return decision;
}

static int same_state(const trellis_t *x, const trellis_t *y) {
  for (int s = 0; s < STATES; s++)
    if (x->pm[s] != y->pm[s] || x->member[s] != y->member[s]) return 0;
  return 1;
}

static int trace(const uint16_t *decision, int state, int from, int to) {
  for (int j = from; j > to; j--) state = source_state(state, decision[j] >> (2 * state) & 3);
  return state;
}

// -----------------------------------------------------------------------------
// Runs of late-tap vectors
// -----------------------------------------------------------------------------
// Consecutive vectors are kept as one run and judged when it ends. The
// stream of a run starts 16 symbols before its second vector, so the
// decided regions of its blocks are those of the lane. A block is judged
// when the MLSE decided its vector.
typedef struct {
  int      shift;
  int      lanes;
  int16_t  table[ENTRIES];
  int64_t  first;
  int64_t  count;
  int64_t  capacity;
  int16_t *y;
  uint8_t *sym;
  uint8_t *mlse;

  int64_t  runs;
  int64_t  blocks;
  int64_t  merge_events;
  int64_t  state_events;
  int64_t  events;
  int64_t  event_differs;
  int64_t  mismatched;
  int64_t  block_differs;
  int64_t  model_differs;
  int64_t  model_symbols;
  int64_t  model_blocks;
  int64_t  model_events;
  int64_t  model_merges;
  int64_t  model_states;
} invariant_t;

static invariant_t inv;

static unsigned vec_get(const svBitVecVal *v, int lsb, int width) {
  unsigned value = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    value |= ((v[bit >> 5] >> (bit & 31)) & 1u) << i;
  }
  return value;
}

static void report_block(int64_t vector, int block, const char *what) {
  if (inv.mismatched + inv.block_differs <= 10)
    printf("ERROR   eight-state block %d of vector %lld: %s\n", block, (long long)vector, what);
}

static void check_run(void) {
  int     lanes = inv.lanes;
  int64_t skip  = lanes - WARMUP;
  int64_t n     = inv.count * lanes - skip;
  if (inv.count < 3) {
    inv.count = 0;
    return;
  }
  const int16_t *y      = inv.y + skip;
  const uint8_t *sym    = inv.sym + skip;
  uint16_t      *path   = (uint16_t *)malloc((size_t)n * sizeof(uint16_t));
  uint8_t       *full   = (uint8_t *)malloc((size_t)n);
  uint8_t       *model  = (uint8_t *)malloc((size_t)n);
  trellis_t     *marks  = (trellis_t *)malloc((size_t)(n / BLOCK + 1) * sizeof(trellis_t));
  if (!path || !full || !model || !marks) abort();
  inv.runs++;

  // Full-length run, keeping its state after symbol 16 of every block
  trellis_t t;
  memset(&t, 0, sizeof(t));
  for (int64_t k = 0; k < n; k++) {
    path[k] = trellis_step(&t, y[k], inv.table, inv.shift);
    if (k % BLOCK == WARMUP) marks[k / BLOCK] = t;
  }
  int state = best_state(&t);
  for (int64_t k = n - 1; k >= 0; k--) {
    full[k] = (uint8_t)(state >> 1);
    state   = source_state(state, path[k] >> (2 * state) & 3);
  }

  // The model's full-length run and its own count of the events
  dm_bt_mlse8_full(y, n, inv.table, inv.shift, model);
  for (int64_t k = 0; k < n; k++) inv.model_symbols += model[k] != full[k];
  dm_bt_mlse8_stats_t stats;
  dm_bt_mlse8_invariant(y, n, inv.table, inv.shift, &stats);
  inv.model_blocks += stats.blocks;
  inv.model_events += stats.events;
  inv.model_merges += stats.merge_events;
  inv.model_states += stats.state_events;

  for (int64_t start = 0; start + STEPS <= n; start += BLOCK) {
    int64_t vector = inv.first + (skip + start + WARMUP) / lanes;
    int     block  = (int)(((skip + start + WARMUP) % lanes) / BLOCK);
    uint16_t decision[STEPS];
    trellis_t own;
    int       state_event = 0;
    memset(&own, 0, sizeof(own));
    for (int j = 0; j < STEPS; j++) {
      decision[j] = trellis_step(&own, y[start + j], inv.table, inv.shift);
      if (j == WARMUP) state_event = !same_state(&own, &marks[start / BLOCK]);
    }
    int end_state   = best_state(&own);
    int merge_state = trace(decision, 0, STEPS - 1, MERGE);
    int merge_event = 0;
    for (int s = 1; s < STATES; s++)
      if (trace(decision, s, STEPS - 1, MERGE) != merge_state) merge_event = 1;
    if (merge_event) inv.merge_events++;
    if (state_event) inv.state_events++;

    // Model-side totals count every block of the stream
    if (!inv.mlse[vector - inv.first]) continue;
    inv.blocks++;

    uint8_t own_sym[BLOCK];
    state = end_state;
    for (int j = STEPS - 1; j >= WARMUP; j--) {
      if (j <= MERGE) own_sym[j - WARMUP] = (uint8_t)(state >> 1);
      state = source_state(state, decision[j] >> (2 * state) & 3);
    }
    const uint8_t *lane = sym + start + WARMUP;
    if (memcmp(own_sym, lane, BLOCK)) {
      inv.block_differs++;
      report_block(vector, block, "lane decisions differ from the block run of the testbench");
    }

    int differs = memcmp(lane, full + start + WARMUP, BLOCK) != 0;
    if (merge_event || state_event) {
      inv.events++;
      inv.event_differs += differs;
    } else if (differs) {
      inv.mismatched++;
      report_block(vector, block, "no overlap-deficit event, yet it differs from the full-length run");
    }
  }
  free(path);
  free(full);
  free(model);
  free(marks);
  inv.count = 0;
}

void tb_mlse8_reset(int shift, int lanes) {
  free(inv.y);
  free(inv.sym);
  free(inv.mlse);
  memset(&inv, 0, sizeof(inv));
  inv.shift = shift & 7;
  inv.lanes = lanes;
}

void tb_mlse8_table(int index, int value) { inv.table[index & (ENTRIES - 1)] = (int16_t)value; }

void tb_mlse8_push(int64_t vector, const svBitVecVal *y, const svBitVecVal *sym, int mlse) {
  int lanes = inv.lanes;
  if (lanes <= 0) return;
  if (inv.count && vector != inv.first + inv.count) check_run();
  if (!inv.count) inv.first = vector;
  if (inv.count == inv.capacity) {
    inv.capacity = inv.capacity ? 2 * inv.capacity : 1024;
    inv.y    = (int16_t *)realloc(inv.y, sizeof(int16_t) * (size_t)(inv.capacity * lanes));
    inv.sym  = (uint8_t *)realloc(inv.sym, (size_t)(inv.capacity * lanes));
    inv.mlse = (uint8_t *)realloc(inv.mlse, (size_t)inv.capacity);
    if (!inv.y || !inv.sym || !inv.mlse) abort();
  }
  int64_t base = inv.count * lanes;
  for (int p = 0; p < lanes; p++) {
    unsigned raw          = vec_get(y, Y_BITS * p, Y_BITS);
    inv.y[base + p]       = (int16_t)((int)(raw ^ (1u << (Y_BITS - 1))) - (1 << (Y_BITS - 1)));
    inv.sym[base + p]     = (uint8_t)vec_get(sym, 2 * p, 2);
  }
  inv.mlse[inv.count] = mlse != 0;
  inv.count++;
}

// Returns 1 when a block outside an event differs from the full-length run,
// when a lane block differs from the block run, or when the model's
// full-length run or event count differs from the testbench's
int tb_mlse8_finish(int64_t *blocks, int64_t *events, int64_t *merge_events,
                    int64_t *event_differs, int64_t *mismatched) {
  check_run();
  *blocks        = inv.blocks;
  *events        = inv.events;
  *merge_events  = inv.merge_events;
  *event_differs = inv.event_differs;
  *mismatched    = inv.mismatched;
  printf("INFO    eight-state block invariant: %lld runs, %lld lane blocks, %lld events "
         "(%lld merge, %lld state over every block of the streams), %lld events differ, "
         "%lld blocks outside an event differ, %lld lane blocks differ from the block run\n",
         (long long)inv.runs, (long long)inv.blocks, (long long)inv.events,
         (long long)inv.merge_events, (long long)inv.state_events, (long long)inv.event_differs,
         (long long)inv.mismatched, (long long)inv.block_differs);
  printf("INFO    model over the same streams: %lld blocks, %lld events (%lld merge, %lld state), "
         "%lld full-length symbols differ from the testbench's\n",
         (long long)inv.model_blocks, (long long)inv.model_events, (long long)inv.model_merges,
         (long long)inv.model_states, (long long)inv.model_symbols);
  int failed = inv.mismatched || inv.block_differs || inv.model_symbols;
  if (inv.model_merges != inv.merge_events || inv.model_states != inv.state_events) {
    printf("ERROR   the model counts %lld merge and %lld state events, the testbench %lld and %lld\n",
           (long long)inv.model_merges, (long long)inv.model_states, (long long)inv.merge_events,
           (long long)inv.state_events);
    failed = 1;
  }
  if (inv.model_symbols)
    printf("ERROR   the model's full-length run differs from the testbench's in %lld symbols\n",
           (long long)inv.model_symbols);
  return failed;
}

#ifdef __cplusplus
}
#endif
