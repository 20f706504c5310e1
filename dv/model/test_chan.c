// =============================================================================
// test_chan.c : self-test of the channel and floating-point models
// =============================================================================
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dm_chan.h"
#include "dm_float.h"

#define LANES        224
#define BER_VECTORS  1000
#define BER_LIMIT    1e-5
#define CURSOR       8

static int failures;

static void check(int pass, const char *name, const char *detail) {
  printf("%-44s %s  %s\n", name, pass ? "ok  " : "FAIL", detail);
  if (!pass) failures++;
}

// -----------------------------------------------------------------------------
// Integer FFE and slicer, as the lane computes them
// -----------------------------------------------------------------------------
typedef struct {
  int    coef[DM_CHAN_TAPS];
  int    scale;
  int    precoder;
  int    previous;
  int8_t window[3 * LANES];
} lane_rx_t;

static int slice_level(int y, int scale) {
  if (y < -2 * scale) return 0;
  if (y < 0) return 1;
  if (y < 2 * scale) return 2;
  return 3;
}

// Decisions for the vector before the one given
static void lane_rx_step(lane_rx_t *rx, const int8_t *samples, int *bits) {
  memmove(rx->window, rx->window + LANES, 2 * LANES);
  memcpy(rx->window + 2 * LANES, samples, LANES);
  for (int q = 0; q < LANES; q++) {
    const int8_t *centre = rx->window + LANES + q + CURSOR;
    int32_t sum = 0;
    for (int k = 0; k < DM_CHAN_TAPS; k++) sum += rx->coef[k] * centre[-k];
    int y     = (sum + 32) >> 6;
    int level = slice_level(y, rx->scale);
    int gray  = rx->precoder ? (level + rx->previous) & 3 : level;
    rx->previous = level;
    bits[q] = dm_chan_gray_decode(gray);
  }
}

static int bit_errors(int a, int b) {
  int x = (a ^ b) & 3;
  return (x & 1) + (x >> 1);
}

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------
static void test_determinism(void) {
  dm_chan_t *a = dm_chan_create(DM_CHAN_JITTERY, 1234, LANES);
  dm_chan_t *b = dm_chan_create(DM_CHAN_JITTERY, 1234, LANES);
  dm_chan_t *d = dm_chan_create(DM_CHAN_JITTERY, 1235, LANES);
  int8_t sa[LANES], sb[LANES], sd[LANES];
  int    trim[DM_CHAN_SLICES];
  int    same = 1, differs = 0;
  for (int v = 0; v < 300; v++) {
    int code = (v * 37) & 127;
    for (int s = 0; s < DM_CHAN_SLICES; s++) trim[s] = ((v + s) % 64) - 32;
    dm_chan_step(a, code, trim, sa);
    dm_chan_step(b, code, trim, sb);
    dm_chan_step(d, code, trim, sd);
    same &= memcmp(sa, sb, LANES) == 0;
    differs |= memcmp(sa, sd, LANES) != 0;
  }
  check(same, "determinism, same seed", "300 vectors identical");
  check(differs, "determinism, other seed", "samples differ");
  dm_chan_free(a);
  dm_chan_free(b);
  dm_chan_free(d);
}

static int compare_step(dm_chan_t *a, int code_a, dm_chan_t *b, int code_b) {
  int8_t sa[LANES], sb[LANES];
  double xa[LANES], xb[LANES];
  dm_chan_step(a, code_a, NULL, sa);
  dm_chan_step(b, code_b, NULL, sb);
  dm_chan_last_analog(a, xa);
  dm_chan_last_analog(b, xb);
  return memcmp(sa, sb, LANES) == 0 && memcmp(xa, xb, sizeof(xa)) == 0;
}

static void test_phase_wrap(void) {
  int8_t s[LANES];
  char   detail[96];

  // 127 -> 0 is +1 code, compared with 0 -> 0 and a static 1 UI offset
  dm_chan_t *a = dm_chan_create(DM_CHAN_SHORT, 77, LANES);
  dm_chan_t *b = dm_chan_create(DM_CHAN_SHORT, 77, LANES);
  dm_chan_step(a, 127, NULL, s);
  dm_chan_step(b, 0, NULL, s);
  dm_chan_set_phase_offset(b, 1.0);
  int up = compare_step(a, 0, b, 0) && dm_chan_phase_codes(a) == 128;
  snprintf(detail, sizeof(detail), "phase %lld codes", (long long)dm_chan_phase_codes(a));
  check(up, "phase wrap 127 -> 0 equals +1 step", detail);
  dm_chan_free(a);
  dm_chan_free(b);

  // 0 -> 127 is -1 code, compared with 1 -> 0 and a static -1 code offset
  a = dm_chan_create(DM_CHAN_SHORT, 78, LANES);
  b = dm_chan_create(DM_CHAN_SHORT, 78, LANES);
  dm_chan_step(a, 0, NULL, s);
  dm_chan_step(b, 1, NULL, s);
  dm_chan_set_phase_offset(b, -1.0 / DM_CHAN_PI_STEPS);
  int down = compare_step(a, 127, b, 0) && dm_chan_phase_codes(a) == -1;
  snprintf(detail, sizeof(detail), "phase %lld codes", (long long)dm_chan_phase_codes(a));
  check(down, "phase wrap 0 -> 127 equals -1 step", detail);
  dm_chan_free(a);
  dm_chan_free(b);

  // Steps of +63 and -64 accumulate without folding
  a = dm_chan_create(DM_CHAN_SHORT, 79, LANES);
  int     code = 0;
  int64_t expected = 0;
  int     ok = 1;
  for (int v = 0; v < 40; v++) {
    int step = (v < 20) ? 63 : -64;
    if (v > 0) {
      code = (code + step) & 127;
      expected += step;
    }
    dm_chan_step(a, code, NULL, s);
    ok &= dm_chan_phase_codes(a) == expected;
  }
  snprintf(detail, sizeof(detail), "final %lld codes", (long long)expected);
  check(ok, "phase accumulates +63 and -64 steps", detail);
  dm_chan_free(a);
}

static void test_ideal(void) {
  dm_chan_t *c = dm_chan_create(DM_CHAN_IDEAL, 5, LANES);
  int8_t s[LANES];
  int    lsb  = (int)dm_chan_profile_lsb_per_level(DM_CHAN_IDEAL);
  int    bad  = 0;
  for (int v = 0; v < 200; v++) {
    int code = (int)lround(60.0 * sin(0.3 * v));
    dm_chan_step(c, code, NULL, s);
    for (int p = 0; p < LANES; p++) {
      int level = dm_chan_tx_symbol(c, (int64_t)v * LANES + p);
      if (s[p] != (2 * level - 3) * lsb) bad++;
    }
  }
  check(bad == 0, "ideal profile reproduces levels", "200 vectors, codes within +/-60");

  // Retiming latency, offset, gain and saturation per slice
  dm_chan_set_slice_latency(c, 5, 1);
  dm_chan_set_slice_offset(c, 6, 3.0);
  dm_chan_set_slice_gain(c, 7, 0.5);
  dm_chan_set_slice_saturate(c, 8, DM_CHAN_SAT_HIGH);
  dm_chan_set_slice_saturate(c, 9, DM_CHAN_SAT_LOW);
  bad = 0;
  for (int v = 200; v < 260; v++) {
    dm_chan_step(c, 0, NULL, s);
    for (int p = 0; p < LANES; p++) {
      int     slice = p % DM_CHAN_SLICES;
      int64_t n     = (int64_t)(slice == 5 ? v + 1 : v) * LANES + p;
      int     ideal = (2 * dm_chan_tx_symbol(c, n) - 3) * lsb;
      int     want  = ideal;
      if (slice == 6) want = ideal + 3;
      if (slice == 7) want = ideal / 2;
      if (slice == 8) want = 127;
      if (slice == 9) want = -128;
      if (s[p] != want) bad++;
    }
  }
  check(bad == 0, "slice latency, offset, gain, saturation", "60 vectors");
  dm_chan_free(c);
}

// Decode an ideal-profile channel with a burst and return the error span
static int burst_errors(int shift, int *first, int *last) {
  dm_chan_t *c = dm_chan_create(DM_CHAN_IDEAL, 11, LANES);
  dm_chan_set_precoder(c, 1);
  dm_chan_set_burst(c, 1000, 5);
  dm_chan_set_burst_shift(c, shift);
  int    scale = 4 * (int)dm_chan_profile_lsb_per_level(DM_CHAN_IDEAL);
  int8_t s[LANES];
  int    previous = 0, errors = 0, levels_ok = 1;
  *first = -1;
  *last  = -1;
  for (int v = 0; v < 20; v++) {
    dm_chan_step(c, 0, NULL, s);
    for (int p = 0; p < LANES; p++) {
      int64_t n     = (int64_t)v * LANES + p;
      int     level = slice_level(s[p] * 4, scale);
      int     bits  = dm_chan_gray_decode((level + previous) & 3);
      previous = level;
      levels_ok &= level == dm_chan_tx_symbol(c, n);
      if (bits != dm_chan_tx_bits(c, n)) {
        errors++;
        if (*first < 0) *first = (int)n;
        *last = (int)n;
      }
    }
  }
  dm_chan_free(c);
  return levels_ok ? errors : -1;
}

static void test_narrow_and_scaled(void) {
  dm_chan_t *c = dm_chan_create(DM_CHAN_IDEAL, 9, 32);
  int8_t     s[32];
  int        bad = 0;
  for (int v = 0; v < 100; v++) {
    dm_chan_step(c, v & 15, NULL, s);
    for (int p = 0; p < 32; p++) bad += s[p] != (2 * dm_chan_tx_symbol(c, (int64_t)v * 32 + p) - 3) * 32;
  }
  check(bad == 0 && dm_chan_create(DM_CHAN_IDEAL, 9, 48) == NULL, "32-lane channel, bad width refused",
        "100 vectors");
  dm_chan_free(c);

  c = dm_chan_create(DM_CHAN_SHORT, 0, LANES);
  int  full[DM_CHAN_TAPS], half[DM_CHAN_TAPS], scale;
  char detail[96];
  dm_chan_design_ffe(c, CURSOR, full, &scale);
  int rc = dm_chan_design_ffe_scaled(c, CURSOR, scale / 2.0, half);
  snprintf(detail, sizeof(detail), "main tap %d for L %d, %d for L %.1f", full[CURSOR], scale,
           half[CURSOR], scale / 2.0);
  check(rc == 0 && abs(2 * half[CURSOR] - full[CURSOR]) <= 2, "FFE design at a chosen scale", detail);
  dm_chan_free(c);
}

static void test_precoder(void) {
  dm_chan_t *c = dm_chan_create(DM_CHAN_SHORT, 11, LANES);
  int8_t     s[LANES];
  dm_chan_set_precoder(c, 1);
  for (int v = 0; v < 100; v++) dm_chan_step(c, 0, NULL, s);

  // Transmitter-side round trip
  int     tx_bad = 0;
  int64_t start  = dm_chan_tx_generated(c) - 20000;
  for (int64_t n = start; n < start + 19000; n++) {
    int g = (dm_chan_tx_symbol(c, n) + dm_chan_tx_symbol(c, n - 1)) & 3;
    if (dm_chan_gray_decode(g) != dm_chan_tx_bits(c, n)) tx_bad++;
  }
  check(tx_bad == 0, "precoder round trip", "19000 symbols");
  dm_chan_free(c);

  // Burst of 5 symbols at 1000
  char detail[96];
  int  first, last;
  int  errors = burst_errors(2, &first, &last);
  snprintf(detail, sizeof(detail), "%d symbol errors at %d..%d", errors, first, last);
  check(errors == 2 && first == 1000 && last == 1005, "burst shift 2 decodes with edge errors",
        detail);
  errors = burst_errors(1, &first, &last);
  snprintf(detail, sizeof(detail), "%d symbol errors at %d..%d", errors, first, last);
  check(errors == 6 && first == 1000 && last == 1005, "burst shift 1 corrupts whole span",
        detail);
}

static void test_prbs(void) {
  dm_chan_t *c = dm_chan_create(DM_CHAN_LONG, 21, LANES);
  int8_t     s[LANES];
  for (int v = 0; v < 20; v++) dm_chan_step(c, 0, NULL, s);

  // Stream bit 2n is the LSB of symbol n, and b[k] = b[k-31] ^ b[k-28]
  int     bad     = 0;
  int64_t symbols = dm_chan_tx_generated(c);
  uint8_t *stream = malloc((size_t)(2 * symbols));
  for (int64_t n = 0; n < symbols; n++) {
    int bits          = dm_chan_tx_bits(c, n);
    stream[2 * n]     = (uint8_t)(bits & 1);
    stream[2 * n + 1] = (uint8_t)(bits >> 1);
  }
  for (int64_t k = 31; k < 2 * symbols; k++) bad += stream[k] != (stream[k - 31] ^ stream[k - 28]);
  char detail[96];
  snprintf(detail, sizeof(detail), "%lld stream bits", (long long)(2 * symbols));
  check(bad == 0, "PRBS31 recurrence on the bit stream", detail);
  free(stream);
  dm_chan_free(c);
}

static void test_los_and_ppm(void) {
  dm_chan_t *c = dm_chan_create(DM_CHAN_SHORT, 3, LANES);
  int8_t s[LANES];
  dm_chan_set_los(c, 1);
  double power = 0.0;
  for (int v = 0; v < 50; v++) {
    dm_chan_step(c, 0, NULL, s);
    for (int p = 0; p < LANES; p++) power += (double)s[p] * s[p];
  }
  double rms = sqrt(power / (50.0 * LANES));
  char   detail[96];
  snprintf(detail, sizeof(detail), "rms %.2f LSB", rms);
  check(rms < 6.0, "loss of signal keeps only noise", detail);
  dm_chan_free(c);

  // A code ramp that cancels +150 ppm keeps the symbol offset at zero
  c = dm_chan_create(DM_CHAN_SHORT, 3, LANES);
  dm_chan_set_ppm(c, 150.0);
  int    drift = 1;
  double phase = 0.0;
  for (int v = 0; v < 20000; v++) {
    dm_chan_step(c, (int)lround(phase) & 127, NULL, s);
    phase -= 150e-6 * LANES * DM_CHAN_PI_STEPS;
    if (dm_chan_symbol_offset(c) != 0) drift = 0;
  }
  snprintf(detail, sizeof(detail), "phase %.1f UI after 20000 vectors", dm_chan_phase_ui(c));
  check(drift, "ppm tracked across code wraps", detail);
  dm_chan_free(c);
}

// -----------------------------------------------------------------------------
// Slice mismatch draw and the ideal-ADC reference
// -----------------------------------------------------------------------------
static void test_mismatch(void) {
  dm_chan_t *a = dm_chan_create(DM_CHAN_SHORT, 5, 32);
  dm_chan_t *b = dm_chan_create(DM_CHAN_SHORT, 5, 32);
  int8_t     sa[32], sb[32];
  double     analog[32], reference[32];
  int        inside = 1, same = 1, spread = 0;
  double     worst = 0.0;
  char       detail[96];

  // the draw leaves the noise stream alone, so both channels stay in step
  dm_chan_draw_mismatch(a, 77, 3.0, 0.04, 0.02);
  dm_chan_draw_mismatch(b, 77, 3.0, 0.04, 0.02);
  for (int s = 0; s < DM_CHAN_SLICES; s++) {
    double offset = dm_chan_slice_offset(a, s);
    double gain   = dm_chan_slice_gain(a, s);
    double skew   = dm_chan_slice_skew(a, s);
    inside &= fabs(offset) <= 3.0 && fabs(gain - 1.0) <= 0.04 && fabs(skew) <= 0.02;
    same &= offset == dm_chan_slice_offset(b, s) && skew == dm_chan_slice_skew(b, s);
    spread |= fabs(offset) > 1.5;
  }
  check(inside && same && spread, "slice mismatch draw", "within 3 LSB, 4 %, 0.02 UI, repeatable");

  dm_chan_set_reference(b, 1);
  for (int v = 0; v < 50; v++) {
    dm_chan_step(a, 0, NULL, sa);
    dm_chan_step(b, 0, NULL, sb);
    same &= memcmp(sa, sb, sizeof(sa)) == 0;
  }
  check(same, "reference leaves the samples alone", "50 vectors identical");

  // with no slice error the reference is the ADC input itself
  dm_chan_t *c = dm_chan_create(DM_CHAN_SHORT, 5, 32);
  dm_chan_set_reference(c, 1);
  for (int v = 0; v < 50; v++) {
    dm_chan_step(c, 0, NULL, sa);
    dm_chan_last_analog(c, analog);
    dm_chan_last_reference(c, reference);
    for (int p = 0; p < 32; p++)
      if (fabs(analog[p] - reference[p]) > worst) worst = fabs(analog[p] - reference[p]);
  }
  snprintf(detail, sizeof(detail), "largest difference %.2e LSB", worst);
  check(worst < 1e-9, "reference without slice error", detail);
  dm_chan_free(a);
  dm_chan_free(b);
  dm_chan_free(c);
}

static void test_ber(int profile, int precoder) {
  dm_chan_t *c  = dm_chan_create(profile, 0, LANES);
  lane_rx_t *rx = calloc(1, sizeof(*rx));
  dm_chan_set_precoder(c, precoder);
  rx->precoder = precoder;
  int ok = dm_chan_design_ffe(c, CURSOR, rx->coef, &rx->scale) == 0;

  int8_t  s[LANES];
  int     bits[LANES];
  int64_t errors = 0, counted = 0;
  for (int v = 0; v < BER_VECTORS + 3; v++) {
    dm_chan_step(c, 0, NULL, s);
    lane_rx_step(rx, s, bits);
    if (v < 3) continue;
    for (int q = 0; q < LANES; q++) {
      errors += bit_errors(bits[q], dm_chan_tx_bits(c, (int64_t)(v - 1) * LANES + q));
      counted += 2;
    }
  }
  double ber = (double)errors / (double)counted;
  char   name[64], detail[96];
  snprintf(name, sizeof(name), "BER %s, %.1f dB, precoder %d", dm_chan_profile_name(profile),
           dm_chan_get_snr_db(c), precoder);
  snprintf(detail, sizeof(detail), "L %d, %lld symbols, %lld bit errors, BER %.2e", rx->scale,
           (long long)(counted / 2), (long long)errors, ber);
  check(ok && ber < BER_LIMIT, name, detail);
  dm_chan_free(c);
  free(rx);
}

// Ideal profile fed through a strong transmit filter at cursor 1. The FFE
// designed with the filter must decide every symbol, and a design given the
// filter mirrored must not.
static int filter_errors(int mirrored) {
  static const double filter[3]  = {-0.15, 0.6, -0.25};
  static const double nominal[4] = {-3.0, -1.0, 1.0, 3.0};
  const int  vectors = 200;
  const int  count   = (vectors + 4) * LANES;
  dm_chan_t *c       = dm_chan_create(DM_CHAN_IDEAL, 7, LANES);
  lane_rx_t *rx      = calloc(1, sizeof(*rx));
  int       *symbol  = malloc(sizeof(int) * (size_t)(count + 1));
  double     design[3];
  int        errors  = 0;

  uint32_t state = 12345u;
  for (int m = 0; m <= count; m++) {
    state     = state * 1664525u + 1013904223u;
    symbol[m] = (int)(state >> 30);
  }
  for (int k = 0; k < 3; k++) design[k] = filter[mirrored ? 2 - k : k];

  if (dm_chan_set_external(c, nominal) != 0 || dm_chan_set_design_filter(c, design, 3, 1) != 0 ||
      dm_chan_design_ffe(c, CURSOR, rx->coef, &rx->scale) != 0)
    errors = -1;
  for (int m = 0; errors >= 0 && m < count; m++) {
    double level = filter[1] * nominal[symbol[m]] + filter[2] * (m > 0 ? nominal[symbol[m - 1]] : 0.0) +
                   filter[0] * nominal[symbol[m + 1]];
    dm_chan_push_level(c, level, symbol[m], dm_chan_gray_decode(symbol[m]));
  }

  int8_t s[LANES];
  int    bits[LANES];
  for (int v = 0; errors >= 0 && v < vectors + 3; v++) {
    dm_chan_step(c, 0, NULL, s);
    lane_rx_step(rx, s, bits);
    if (v < 3) continue;
    for (int q = 0; q < LANES; q++)
      errors += bit_errors(bits[q], dm_chan_tx_bits(c, (int64_t)(v - 1) * LANES + q));
  }
  dm_chan_free(c);
  free(rx);
  free(symbol);
  return errors;
}

static void test_design_filter(void) {
  char detail[96];
  int  matched  = filter_errors(0);
  int  mirrored = filter_errors(1);
  snprintf(detail, sizeof(detail), "%d bit errors, %d with the filter mirrored", matched, mirrored);
  check(matched == 0 && mirrored > 0, "FFE design through a transmit filter", detail);
}

static void test_float_ber(int profile) {
  double snr = dm_chan_profile_snr_ber1e4(profile);
  double ber = dm_float_ber(profile, 0, snr, CURSOR, 0, 1000000);
  char   name[64], detail[96];
  snprintf(name, sizeof(name), "float BER %s at %.1f dB", dm_chan_profile_name(profile), snr);
  snprintf(detail, sizeof(detail), "BER %.2e over 1e6 symbols", ber);
  check(ber > 0.5e-4 && ber < 2e-4, name, detail);
}

int main(void) {
  test_determinism();
  test_phase_wrap();
  test_ideal();
  test_narrow_and_scaled();
  test_precoder();
  test_prbs();
  test_los_and_ppm();
  test_mismatch();
  test_design_filter();
  for (int profile = 0; profile < 3; profile++) test_ber(profile, 0);
  for (int profile = 0; profile < 3; profile++) test_ber(profile, 1);
  for (int profile = 0; profile < 3; profile++) test_float_ber(profile);

  if (failures) {
    printf("TEST FAILED (%d)\n", failures);
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}
