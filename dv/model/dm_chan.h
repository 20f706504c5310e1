// =============================================================================
// dm_chan.h : channel, TI-ADC and phase-interpolator model
// =============================================================================
#ifndef DM_CHAN_H
#define DM_CHAN_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define DM_CHAN_SLICES      32
#define DM_CHAN_TAPS        32
#define DM_CHAN_PI_STEPS    128
#define DM_CHAN_TRIM_STEPS  1024
#define DM_CHAN_HISTORY     (1 << 18)
#define DM_CHAN_FILTER_TAPS 8

// Profiles 0 to 2 are the verification channels. Profile 3 has no ISI, no
// level compression, no noise and no jitter, so a sample is exactly the
// transmitted level times the full-scale factor.
#define DM_CHAN_SHORT       0
#define DM_CHAN_LONG        1
#define DM_CHAN_JITTERY     2
#define DM_CHAN_IDEAL       3
#define DM_CHAN_PROFILES    4

#define DM_CHAN_SRC_PRBS31  0
#define DM_CHAN_SRC_RANDOM  1

#define DM_CHAN_SAT_OFF     0
#define DM_CHAN_SAT_HIGH    1
#define DM_CHAN_SAT_LOW     (-1)
#define DM_CHAN_SAT_CLIP    2

typedef struct dm_chan dm_chan_t;

// -----------------------------------------------------------------------------
// Life cycle
// -----------------------------------------------------------------------------
// lanes must be a multiple of 32 from 32 to 224. A seed of 0 selects the
// profile's own fixed seed. Returns NULL on a bad argument.
dm_chan_t  *dm_chan_create(int profile, uint32_t seed, int lanes);
void        dm_chan_free(dm_chan_t *c);
const char *dm_chan_profile_name(int profile);
int         dm_chan_lanes(const dm_chan_t *c);

// Profile table values, also valid before any channel exists
double      dm_chan_profile_snr_db(int profile);
double      dm_chan_profile_snr_ber1e4(int profile);
double      dm_chan_profile_lsb_per_level(int profile);

// -----------------------------------------------------------------------------
// Channel settings
// -----------------------------------------------------------------------------
// SNR is the mean square of the transmitted (compressed) levels over the
// noise variance at the ADC input, both in level units.
void        dm_chan_set_snr_db(dm_chan_t *c, double snr_db);
double      dm_chan_get_snr_db(const dm_chan_t *c);
void        dm_chan_set_ppm(dm_chan_t *c, double ppm);
void        dm_chan_set_rj(dm_chan_t *c, double rms_ui);
void        dm_chan_set_sj(dm_chan_t *c, double amplitude_ui, double freq_baud);
void        dm_chan_set_phase_offset(dm_chan_t *c, double ui);
void        dm_chan_set_los(dm_chan_t *c, int on);

// Source and precoder changes apply from the next symbol not yet generated.
// The generator runs at most a few hundred symbols ahead of sampling, so set
// them before the first step for a clean stream.
void        dm_chan_set_source(dm_chan_t *c, int source, uint32_t seed);
void        dm_chan_set_precoder(dm_chan_t *c, int on);

// Symbols start..start+length-1 are sent at level index (p + shift) mod 4. The
// precoder state and dm_chan_tx_bits are not affected, so with precoding on
// and a shift of 2 only the first symbol of the burst and the one after it
// decode wrongly. A new call replaces the previous burst, and length 0 clears
// it.
void        dm_chan_set_burst(dm_chan_t *c, int64_t start, int length);

// Level shift of burst symbols, 1 to 3 (default 2). A shift of 1 or 3 makes
// every precoded symbol inside the burst decode wrongly as well.
void        dm_chan_set_burst_shift(dm_chan_t *c, int shift);

// External transmitter. The channel then sends the levels pushed to it instead
// of its own symbols, and symbol n is the n-th level pushed. level[4] holds
// the nominal level of each index, which replaces the profile's levels for
// the SNR and the FFE design. Every level is AC-coupled by the mean of those
// four. Returns -1 once the channel has stepped. A sample that reaches a
// symbol not yet pushed takes level 0 there and counts as starved. Bursts
// and the channel's own source and precoder have no effect.
int         dm_chan_set_external(dm_chan_t *c, const double *level);
void        dm_chan_push_level(dm_chan_t *c, double level, int symbol, int bits);
int64_t     dm_chan_external_starved(const dm_chan_t *c);

// Symbol filter of the external transmitter, for the FFE design only: the
// design then sees the pulse as sum over k of taps[k] h(j + cursor - k), in
// the transmitter's convention that tap cursor weighs the current symbol.
// Unity is 1.0 and count 0 removes the filter. The pushed levels must
// already carry it. Returns -1 on a bad argument.
int         dm_chan_set_design_filter(dm_chan_t *c, const double *taps, int count, int cursor);

// -----------------------------------------------------------------------------
// ADC slice settings
// -----------------------------------------------------------------------------
void        dm_chan_set_slice_offset(dm_chan_t *c, int slice, double lsb);
void        dm_chan_set_slice_gain(dm_chan_t *c, int slice, double gain);
void        dm_chan_set_slice_skew(dm_chan_t *c, int slice, double ui);
void        dm_chan_set_slice_latency(dm_chan_t *c, int slice, int early);
void        dm_chan_set_slice_saturate(dm_chan_t *c, int slice, int mode);

// Uniform offset, gain and skew mismatch of every slice within the given
// spreads (LSB, fraction of unity, UI), drawn from seed alone
void        dm_chan_draw_mismatch(dm_chan_t *c, uint32_t seed, double offset_lsb,
                                  double gain_spread, double skew_ui);
double      dm_chan_slice_offset(const dm_chan_t *c, int slice);
double      dm_chan_slice_gain(const dm_chan_t *c, int slice);
double      dm_chan_slice_skew(const dm_chan_t *c, int slice);

// -----------------------------------------------------------------------------
// Sampling
// -----------------------------------------------------------------------------
// One lane clock cycle. pi_code is taken modulo 128 and its step from the
// previous call is read as a signed step in -64..63. The first call after
// create sets the phase to pi_code. skew_trim holds 32 signed codes
// (1/1024 UI each, positive samples later) and may be NULL for all zero.
// samples receives lanes values, index 0 oldest.
void        dm_chan_step(dm_chan_t *c, int pi_code, const int *skew_trim,
                         int8_t *samples);

// ADC input of the last step in LSB, before rounding and saturation, at the
// same positions as the samples (early slices included)
void        dm_chan_last_analog(const dm_chan_t *c, double *analog);

// Ideal-ADC reference of every step while it is on: the same signal, noise
// and jitter at the nominal instant, without slice offset, gain, skew, trim
// or saturation. It costs a second pulse sum per sample. last_reference
// returns -1 while the reference is off.
int         dm_chan_set_reference(dm_chan_t *c, int on);
int         dm_chan_last_reference(const dm_chan_t *c, double *analog);

int64_t     dm_chan_vector_count(const dm_chan_t *c);
int64_t     dm_chan_phase_codes(const dm_chan_t *c);
double      dm_chan_phase_ui(const dm_chan_t *c);

// Nearest transmitted symbol to sample n at the current phase, clock offset
// and static phase offset, minus n. Jitter and slice skew are ignored.
int64_t     dm_chan_symbol_offset(const dm_chan_t *c);

// -----------------------------------------------------------------------------
// Transmitted data
// -----------------------------------------------------------------------------
// Level index 0..3 for -3, -1, +1, +3 as sent (after precoding and burst),
// and the two source bits as (MSB << 1) | LSB. Both return -1 when symbol n
// has not been generated or has left the history ring.
int         dm_chan_tx_symbol(const dm_chan_t *c, int64_t n);
int         dm_chan_tx_bits(const dm_chan_t *c, int64_t n);
int64_t     dm_chan_tx_generated(const dm_chan_t *c);

// -----------------------------------------------------------------------------
// FFE design
// -----------------------------------------------------------------------------
// MMSE 32-tap design for the sampled pulse at pi code 0, no ppm, with
// y[n] = sum c[k] x[n + cursor - k]. The target is 1 + alpha D, a main
// cursor of 1 and a first post-cursor alpha (0 to 1) in level units.

// Real coefficients on ADC input values in LSB, output z = sum c x, unit
// main tap, and the level scale of z in LSB per level unit. Returns 0 on
// success.
int         dm_chan_design_target_real(const dm_chan_t *c, int cursor, double alpha,
                                       double *coef, double *target_scale);

// Expected output z = sum coef x for every pair of current symbol a and
// previous symbol a', at index 4a + a', with the channel's level compression
// and asymmetry. coef is real and on ADC input values, so the lane's
// y = round(sum c x / 64) takes its integer taps divided by 64.
int         dm_chan_design_levels(const dm_chan_t *c, int cursor, const double *coef,
                                  double *table);

// Two-tap target 1 + alpha D + beta D^2 (beta -1 to 1), and the expected z
// for every triple of current symbol a, previous a' and a'' before it, at
// index 16a + 4a' + a''
int         dm_chan_design_target2_real(const dm_chan_t *c, int cursor, double alpha,
                                        double beta, double *coef, double *target_scale);
int         dm_chan_design_levels64(const dm_chan_t *c, int cursor, const double *coef,
                                    double *table);

// Integer form for the lane: 10-bit coefficients (1.0 = 256), the level
// scale L of y = round(sum c x / 64), and the level table in y LSB (NULL
// to skip it). The main tap is 256 unless another tap would pass 500, the
// largest table entry 400 or the largest step between adjacent levels 144.
// ALPHA registers take round(256 alpha). Returns 0 on success.
int         dm_chan_design_target(const dm_chan_t *c, int cursor, double alpha,
                                  int *coef, int *target_scale, double *table);

// Full-response forms (alpha 0). The main tap of dm_chan_design_ffe is 256
// unless another tap would saturate.
int         dm_chan_design_ffe(const dm_chan_t *c, int cursor, int *coef,
                               int *target_scale);
int         dm_chan_design_ffe_real(const dm_chan_t *c, int cursor,
                                    double *coef, double *target_scale);

// Full-response design with the level scale L chosen by the caller (L > 0).
// Returns 1 when a coefficient had to be saturated.
int         dm_chan_design_ffe_scaled(const dm_chan_t *c, int cursor,
                                      double target_scale, int *coef);

// -----------------------------------------------------------------------------
// Symbol coding
// -----------------------------------------------------------------------------
int         dm_chan_gray_encode(int bits);
int         dm_chan_gray_decode(int level);

#ifdef __cplusplus
}
#endif

#endif
