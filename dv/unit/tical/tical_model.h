// =============================================================================
// tical_model.h : cycle model of the TI-ADC calibration unit
// =============================================================================
#ifndef TICAL_MODEL_H
#define TICAL_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define TM_SLICES       32
#define TM_LANES_MAX    256
#define TM_PROCESS      72      // processing cycles after the accumulation
#define TM_WIN_MIN      4
#define TM_WIN_MAX      15
#define TM_GAIN_UNITY   512
#define TM_GAIN_MAX     1023
#define TM_TRIM_MIN     (-32)
#define TM_TRIM_MAX     31
#define TM_OFFSET_MIN   (-128)
#define TM_OFFSET_MAX   127
#define TM_RECIP_SHIFT  12
#define TM_FRAC         4       // fraction bits of the correction state
#define TM_COUNT_MAX    0xFFFFFFFFu
#define TM_LEVEL_MAX    127

typedef struct {
  int enable;
  int freeze;
  int offset_en;
  int gain_en;
  int skew_en;
  int decided;       // decision-directed error, else the plain sample
  int win_log2;
  int offset_step;   // step 2**STEP in 1/16 code
  int gain_step;
  int trim_step;
  int sat_level;
  int sat_count;
} tm_cfg_t;

typedef struct {
  int manual[TM_SLICES];
  int offset[TM_SLICES];
  int gain[TM_SLICES];
  int trim[TM_SLICES];
} tm_host_t;

// Inputs of one cycle at the unit ports
typedef struct {
  int       rst_n;
  int       valid;
  int       los;
  int8_t    sample[TM_LANES_MAX];
  uint32_t  rail;        // positions 0 to 31 corrected from a raw code at a rail
  tm_cfg_t  cfg;
  tm_host_t host;
} tm_in_t;

typedef struct {
  int      lanes;

  // Correction state, 4 fraction bits, and outputs rounded from it
  int      offset_state[TM_SLICES];
  int      gain_state[TM_SLICES];
  int      trim_state[TM_SLICES];
  int      offset[TM_SLICES];
  int      gain[TM_SLICES];
  int      trim[TM_SLICES];
  uint32_t saturated;
  uint32_t updates;

  // Input history
  int      last_valid;
  int      last_sample;          // position LANES-1 of the previous vector
  int      window_valid;
  int      window[TM_SLICES + 2];
  uint32_t window_rail;

  // Level L from the last period, the decisions of the next use it
  int      level;

  // Period
  int      t;
  int      length;               // accumulation cycles N
  int      los_seen;
  int64_t  sum_offset[TM_SLICES];
  int64_t  sum_magnitude[TM_SLICES];
  int64_t  sum_skew[TM_SLICES];
  int64_t  sat_hits[TM_SLICES];

  // Snapshot of the first processing cycle
  tm_cfg_t snap;
  uint32_t snap_manual;
  uint32_t snap_saturated;
  int      snap_update;

  // Last commit, for the testbench
  int      committed;
  int      commit_update;
  uint32_t gain_mask;
  uint32_t skew_mask;
  // Clamps taken by the commits, low and high limit
  long     offset_clamps[2];
  long     gain_clamps[2];
  long     trim_clamps[2];
} tm_t;

void tm_init(tm_t *m, int lanes);
void tm_cycle(tm_t *m, const tm_in_t *in);
int  tm_recip(int n);

#ifdef __cplusplus
}
#endif

#endif
