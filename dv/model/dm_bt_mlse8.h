// =============================================================================
// dm_bt_mlse8.h : eight-state MLSE trellis, bit-true
// =============================================================================
#ifndef DM_BT_MLSE8_H
#define DM_BT_MLSE8_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define DM_BT_MLSE8_STATES    8
#define DM_BT_MLSE8_ENTRIES   64    // index 16a + 4a' + a''
#define DM_BT_MLSE8_STEPS     64
#define DM_BT_MLSE8_WARMUP    16
#define DM_BT_MLSE8_BLOCK     32
#define DM_BT_MLSE8_PM_BITS   14
#define DM_BT_MLSE8_MERGE     47    // last decided step

#define DM_BT_MLSE8_MERGE_EVENT  1
#define DM_BT_MLSE8_START_EVENT  2
#define DM_BT_MLSE8_STATE_EVENT  4

// -----------------------------------------------------------------------------
// One block
// -----------------------------------------------------------------------------
// decision[j] packs the winner k of state s in bits 2s+1:2s, low[j] the
// low-margin bit of state s in bit s and member[j] the survivor bit h[s]
// after step j in bit s. mismatches counts the (step, state) pairs whose
// modulo winner, metric or low-margin bit differs from an exact run of the
// same recursion, so it stays 0 whenever the width is sufficient.
typedef struct {
  uint16_t decision[DM_BT_MLSE8_STEPS];
  uint8_t  low[DM_BT_MLSE8_STEPS];
  uint8_t  member[DM_BT_MLSE8_STEPS];
  int      pm[DM_BT_MLSE8_STATES];
  int      best;
  int      mismatches;
  int      spread;                    // largest exact metric spread
  int      gap;                       // largest exact candidate difference

  // Coverage, one bit per state: the winner tied with another candidate,
  // and a loser exactly at MARGIN or one below it
  uint8_t  tie[DM_BT_MLSE8_STEPS];
  uint8_t  margin_at[DM_BT_MLSE8_STEPS];
  uint8_t  margin_below[DM_BT_MLSE8_STEPS];
  int      full_ties;                 // all four candidates equal
  int      wraps;                     // winners that passed 2**pm_bits
  int      best_tie;                  // another end state equals the best
} dm_bt_mlse8_run_t;

// Runs the 64 steps with metrics of pm_bits bits (the build uses 14)
void dm_bt_mlse8_acs(const int16_t y[64], const int16_t table[64], int shift, int margin,
                     int pm_bits, dm_bt_mlse8_run_t *run);

// Traceback from the best state, and the merge check from all eight
// end states to step 47. Returns 1 on a merge event.
int  dm_bt_mlse8_decide(const dm_bt_mlse8_run_t *run, uint8_t sym[32], uint8_t rel[32]);

void dm_bt_mlse8_block(const int16_t y[64], const int16_t table[64], int shift, int margin,
                       uint8_t sym[32], uint8_t rel[32], int *merge_event);

// Block-local start test: DM_BT_MLSE8_MERGE_EVENT for a merge event, ORed
// with DM_BT_MLSE8_START_EVENT when the sixteen single exact starts and the
// zero start do not all reach one trellis state after step 16
int  dm_bt_mlse8_deficit(const int16_t y[64], const int16_t table[64], int shift);

// Returns 1 when a start with metrics pm and survivor bits member (bit s)
// reaches the zero start's trellis state after step 16
int  dm_bt_mlse8_from(const int16_t y[64], const int16_t table[64], int shift, const int pm[8],
                      uint8_t member);

// -----------------------------------------------------------------------------
// Full-length run
// -----------------------------------------------------------------------------
// Exact metrics, all metrics and survivor bits 0 before symbol 0, traceback
// from the best state after symbol n - 1
void dm_bt_mlse8_full(const int16_t *y, int64_t n, const int16_t table[64], int shift,
                      uint8_t *sym);

// Invariant over a stream with the table held. Blocks are cut as the lane
// cuts a vector, with decided regions from symbol 16 on, and every block
// whose 64 steps fit in the stream is compared with the full-length run. A
// block is an overlap-deficit event when it is a merge event or when its
// zero start leaves step 16 in another trellis state than the full-length
// run at that symbol (DM_BT_MLSE8_STATE_EVENT).
typedef struct {
  int64_t blocks;
  int64_t merge_events;
  int64_t state_events;
  int64_t events;
  int64_t event_differs;      // events that differ from the full-length run
  int64_t clean_differs;      // blocks outside an event that differ
  int64_t first_clean_differs;
  int64_t symbols_differ;
  int64_t start_events;       // block-local start test
  int64_t start_missed;       // state events that the start test misses
} dm_bt_mlse8_stats_t;

void dm_bt_mlse8_invariant(const int16_t *y, int64_t n, const int16_t table[64], int shift,
                           dm_bt_mlse8_stats_t *stats);

#ifdef __cplusplus
}
#endif

#endif
