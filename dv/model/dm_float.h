// =============================================================================
// dm_float.h : double-precision receiver model
// =============================================================================
#ifndef DM_FLOAT_H
#define DM_FLOAT_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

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

// y, level and bits may be NULL. level is the sliced index 0..3 and bits is
// (MSB << 1) | LSB after the precoding inverse and Gray decode.
int         dm_float_step(dm_float_t *f, const double *x, double *y,
                          int *level, int *bits);

// -----------------------------------------------------------------------------
// BER runs
// -----------------------------------------------------------------------------
// Channel profile at pi code 0, designed FFE at the given cursor, PRBS31
// data. Returns the bit error ratio over the given number of symbols, or -1
// on a bad argument.
double      dm_float_ber(int profile, uint32_t seed, double snr_db, int cursor,
                         int precoder, int64_t symbols);

// Bisection on SNR for a target BER, in steps down to 0.05 dB
double      dm_float_find_snr(int profile, uint32_t seed, int cursor,
                              int precoder, double target_ber,
                              int64_t symbols);

#ifdef __cplusplus
}
#endif

#endif
