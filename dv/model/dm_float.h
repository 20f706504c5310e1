// =============================================================================
// dm_float.h : double-precision receiver model
// =============================================================================
#ifndef DM_FLOAT_H
#define DM_FLOAT_H

#include <stdint.h>

#include "dm_chan.h"

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define DM_FLOAT_LEVELS     16    // level table, index 4 * current + previous
#define DM_FLOAT_TRACEBACK  256   // least Viterbi traceback in symbols
#define DM_FLOAT_LEVELS64   64    // index 16 * current + 4 * previous + the one before

#define DM_FLOAT_METRIC_SQUARED   0
#define DM_FLOAT_METRIC_ABSOLUTE  1

typedef struct dm_float dm_float_t;

// -----------------------------------------------------------------------------
// Receiver
// -----------------------------------------------------------------------------
// The FFE is y[n] = sum c[k] x[n + cursor - k] on unquantized ADC inputs, and
// the slicer thresholds are 0 and +/-2L. Outputs of a step belong to the
// vector before the one given, so dm_float_step returns 0 on its first call
// and 1 once outputs are valid.
dm_float_t *dm_float_create(int lanes);
void        dm_float_free(dm_float_t *f);
void        dm_float_reset(dm_float_t *f);
void        dm_float_set_ffe(dm_float_t *f, int cursor, const double *coef,
                             double level_scale);
void        dm_float_set_precoder(dm_float_t *f, int on);

// MMSE design on the channel for the target 1 + alpha D, with the level
// table of that design. Returns 0 on success.
int         dm_float_design(dm_float_t *f, const dm_chan_t *c, int cursor, double alpha);

// y, level and bits may be NULL. level is the sliced index 0..3 and bits is
// (MSB << 1) | LSB after the precoding inverse and Gray decode.
int         dm_float_step(dm_float_t *f, const double *x, double *y,
                          int *level, int *bits);

// -----------------------------------------------------------------------------
// Level table
// -----------------------------------------------------------------------------
// Expected FFE output for each pair of current symbol a and previous symbol
// a', at index 4a + a', in the units of y. dm_float_set_ffe loads the nominal
// table L x {-3, -1, +1, +3} by current symbol. dm_float_reset keeps it.
void        dm_float_set_levels(dm_float_t *f, const double *table);
void        dm_float_get_levels(const dm_float_t *f, double *table);

// Training adds count outputs y with their transmitted level indexes, where
// previous is the symbol sent before symbol[0]. Apply sets every entry that
// saw a symbol to its mean and returns the number of entries left nominal.
void        dm_float_train_clear(dm_float_t *f);
void        dm_float_train(dm_float_t *f, const double *y, const int *symbol,
                           int previous, int count);
int         dm_float_train_apply(dm_float_t *f);

// -----------------------------------------------------------------------------
// MLSE receiver
// -----------------------------------------------------------------------------
// Four-state Viterbi on the level table with squared Euclidean branch
// metrics. Vectors are numbered from 0 at the first step after create or
// reset. A step that brings vector v writes y of vector v - 1, as
// dm_float_step does, and the decisions of vector v - 1 - dm_float_delay.
// It returns 0 on the first step, 1 when only y is valid and 2 when the
// decisions of vector *decided were written too. level is the detected
// index and bits the decoded pair, as for the slicer.
int         dm_float_delay(const dm_float_t *f);
int         dm_float_mlse_step(dm_float_t *f, const double *x, double *y,
                               int64_t *decided, int *level, int *bits);

// Margin of every decision of the vector last decided: the add-compare-select
// difference between the survivor and the runner-up into the decided state,
// in the units of y squared. A low-margin flag compares it with a threshold.
void        dm_float_margins(const dm_float_t *f, double *margin);

// -----------------------------------------------------------------------------
// Eight-state MLSE receiver
// -----------------------------------------------------------------------------
// Reduced-state Viterbi on 1 + alpha D + beta D^2 with the states and
// candidate order of the lane's eight-state trellis and a per-survivor
// a[n-2]. design2 designs the FFE by MMSE for the two-tap target and loads
// its 64-entry table. The metric is the squared error unless set_metric
// selects the absolute error. The step works as dm_float_mlse_step does.
int         dm_float_design2(dm_float_t *f, const dm_chan_t *c, int cursor, double alpha,
                             double beta);
void        dm_float_set_levels64(dm_float_t *f, const double *table);
void        dm_float_set_metric(dm_float_t *f, int form);
int         dm_float_mlse8_step(dm_float_t *f, const double *x, double *y,
                                int64_t *decided, int *level, int *bits);

// -----------------------------------------------------------------------------
// BER runs
// -----------------------------------------------------------------------------
// Channel profile at pi code 0, PRBS31 data. Returns the bit error ratio
// over the given number of symbols, or -1 on a bad argument. The slicer run
// uses the full-response design (alpha 0).
double      dm_float_ber(int profile, uint32_t seed, double snr_db, int cursor,
                         int precoder, int64_t symbols);

// Bisection on SNR for a target slicer BER, in steps down to 0.05 dB
double      dm_float_find_snr(int profile, uint32_t seed, int cursor,
                              int precoder, double target_ber,
                              int64_t symbols);

// Same run with the MLSE on the design for 1 + alpha D. With train at 0 the
// Viterbi takes the design's level table. Otherwise the table is trained on
// the first train symbols, and the ratio is taken over the following
// symbols.
double      dm_float_mlse_ber(int profile, uint32_t seed, double snr_db,
                              int cursor, double alpha, int precoder,
                              int64_t train, int64_t symbols);

// Eight-state run on the design for 1 + alpha D + beta D^2 and its table
double      dm_float_mlse8_ber(int profile, uint32_t seed, double snr_db, int cursor,
                               double alpha, double beta, int form, int precoder,
                               int64_t symbols);

#ifdef __cplusplus
}
#endif

#endif
