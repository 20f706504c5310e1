// =============================================================================
// test_tx.c : self-test of the transmit and DAC models
// =============================================================================
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "dm_chan.h"
#include "dm_dac.h"
#include "dm_tx_bt.h"

#define LANES       64
#define RUN_CYCLES  400
#define SEED        0x2468ACE1u

static int failures;

static void check(int pass, const char *name, const char *detail) {
  printf("%-44s %s  %s\n", name, pass ? "ok  " : "FAIL", detail);
  if (!pass) failures++;
}

// -----------------------------------------------------------------------------
// Port driver
// -----------------------------------------------------------------------------
typedef struct {
  dm_tx_bt_t    *model;
  dm_tx_bt_in_t  in;
  dm_tx_bt_out_t out;
  int64_t        cycle;
} driver_t;

static void driver_open(driver_t *d, int lanes) {
  memset(d, 0, sizeof(*d));
  d->model      = dm_tx_bt_new(lanes);
  d->in.rst_n   = 1;
  d->in.presetn = 1;
}

static void step(driver_t *d) {
  dm_tx_bt_cycle(d->model, &d->in, &d->out);
  d->in.psel = d->in.penable = 0;
  d->cycle++;
}

// Access phase in the current cycle, returns pslverr
static int apb(driver_t *d, int write, uint32_t addr, uint32_t data) {
  d->in.psel    = 1;
  d->in.penable = 1;
  d->in.pwrite  = write;
  d->in.paddr   = addr;
  d->in.pwdata  = data;
  d->in.pstrb   = 0xF;
  step(d);
  return d->out.pslverr;
}

static uint32_t apb_read(driver_t *d, uint32_t addr) {
  apb(d, 0, addr, 0);
  return d->out.prdata;
}

// -----------------------------------------------------------------------------
// Serial PRBS31 reference
// -----------------------------------------------------------------------------
typedef struct {
  int     bit[31];   // bit[j] = b[k - 31 + j]
} lfsr_t;

static void lfsr_load(lfsr_t *l, uint32_t seed) {
  for (int j = 0; j < 31; j++) l->bit[j] = (seed >> j) & 1;
}

static int lfsr_next(lfsr_t *l) {
  int b = l->bit[0] ^ l->bit[3];
  memmove(l->bit, l->bit + 1, 30 * sizeof(int));
  l->bit[30] = b;
  return b;
}

// -----------------------------------------------------------------------------
// Coding and predistortion
// -----------------------------------------------------------------------------
static void test_coding(void) {
  int bad = 0;
  for (int bits = 0; bits < 4; bits++) {
    int level = dm_tx_bt_gray(bits);
    if (dm_chan_gray_encode(bits) != level || dm_chan_gray_decode(level) != bits) bad++;
  }
  check(bad == 0, "Gray map matches the receive side", "4 codes");

  bad = 0;
  for (int s = 0; s < 4; s++)
    for (int previous = 0; previous < 4; previous++)
      if (((dm_tx_bt_precode(s, previous) + previous) & 3) != s) bad++;
  check(bad == 0, "precode step inverts by (p + p') mod 4", "16 pairs");

  int identity[DM_TX_BT_PD_POINTS];
  for (int i = 0; i < DM_TX_BT_PD_POINTS; i++) identity[i] = -128 + 16 * i;
  bad = 0;
  for (int y = -512; y < 512; y++) {
    int expect = (y + 2) >> 2;
    if (expect > 127) expect = 127;
    if (dm_tx_bt_predist(identity, y) != expect) bad++;
  }
  check(bad == 0, "identity table gives (y + 2) >> 2", "y -512..511");
}

// -----------------------------------------------------------------------------
// PRBS31 and precoding end to end
// -----------------------------------------------------------------------------
// The lane runs PRBS31 with the given precoding, and every valid vector is
// checked against a serial LFSR, through the receive side's inverse.
static void test_prbs(int precode) {
  driver_t d;
  lfsr_t   lfsr;
  int      previous = 0;
  int      vectors  = 0;
  int      bad      = 0;
  int      code_bad = 0;
  int      first    = -1;
  char     name[64], detail[96];

  driver_open(&d, LANES);
  lfsr_load(&lfsr, SEED);
  apb(&d, 1, DM_TX_REG_PRBS_SEED, SEED);
  apb(&d, 1, DM_TX_REG_ENC_CTRL, DM_TX_BT_SOURCE_PRBS | precode << 4);
  apb(&d, 1, DM_TX_REG_UPDATE, 1);
  apb(&d, 1, DM_TX_REG_CTRL, 1);
  int64_t start = d.cycle;

  for (int c = 0; c < RUN_CYCLES; c++) {
    step(&d);
    if (!dm_tx_bt_out_valid(d.model)) continue;
    if (first < 0) first = (int)(d.cycle - 1 - start);
    vectors++;
    for (int p = 0; p < LANES; p++) {
      int sent  = dm_tx_bt_symbol(d.model, p);
      int level = precode ? (sent + previous) & 3 : sent;
      int lsb   = lfsr_next(&lfsr);
      int msb   = lfsr_next(&lfsr);
      previous  = sent;
      if (dm_chan_gray_decode(level) != (msb << 1 | lsb)) bad++;
      if (d.out.dac[p] != 16 * (2 * sent - 3)) code_bad++;
    }
  }
  snprintf(name, sizeof(name), "PRBS31 equals serial LFSR, precode %s", precode ? "on" : "off");
  snprintf(detail, sizeof(detail), "%d vectors of %d, %d symbol errors", vectors, LANES, bad);
  check(vectors == RUN_CYCLES - 14 && bad == 0, name, detail);
  snprintf(detail, sizeof(detail), "first vector %d cycles after the start", first);
  check(first == 14 && code_bad == 0, "reset set and identity, levels to codes", detail);
  dm_tx_bt_free(d.model);
}

// -----------------------------------------------------------------------------
// FFE against a direct convolution
// -----------------------------------------------------------------------------
static void test_ffe(int cursor, const int *coef) {
  driver_t         d;
  int              history = RUN_CYCLES * LANES;
  int8_t          *level   = calloc((size_t)history + 2 * LANES, 1);
  int             *y       = calloc((size_t)history + 2 * LANES, sizeof(int));
  int              bad = 0, compared = 0;

  driver_open(&d, LANES);
  for (int k = 0; k < DM_TX_BT_TAPS; k++) apb(&d, 1, DM_TX_REG_FFE_SHADOW_COEF + 4 * k, (uint32_t)coef[k]);
  apb(&d, 1, DM_TX_REG_FFE_SHADOW_CURSOR, cursor);
  apb(&d, 1, DM_TX_REG_COMMIT, 1);
  for (int c = 0; c < 8; c++) step(&d);
  apb(&d, 1, DM_TX_REG_ENC_CTRL, DM_TX_BT_SOURCE_PRBS);
  apb(&d, 1, DM_TX_REG_UPDATE, 1);
  apb(&d, 1, DM_TX_REG_CTRL, 1);

  int n = 0;
  for (int c = 0; c < RUN_CYCLES - 20; c++) {
    step(&d);
    if (!dm_tx_bt_out_valid(d.model)) continue;
    for (int p = 0; p < LANES; p++, n++) {
      level[n] = (int8_t)(2 * dm_tx_bt_symbol(d.model, p) - 3);
      y[n]     = dm_tx_bt_y(d.model, p);
    }
  }

  // The first vector follows a slot without a vector, whose levels are 0
  for (int i = 0; i < n - LANES; i++) {
    int sum = 0;
    for (int k = 0; k < DM_TX_BT_TAPS; k++) {
      int j = i + cursor - k;
      sum += coef[k] * (j >= 0 ? level[j] : 0);
    }
    int expect = (int)floor((sum + 1) / 2.0);
    if (expect > 511) expect = 511;
    if (expect < -512) expect = -512;
    if (y[i] != expect) bad++;
    compared++;
  }

  char name[64], detail[96];
  snprintf(name, sizeof(name), "FFE y equals direct convolution, cursor %d", cursor);
  snprintf(detail, sizeof(detail), "%d positions, %d mismatches", compared, bad);
  check(compared > 0 && bad == 0, name, detail);
  free(level);
  free(y);
  dm_tx_bt_free(d.model);
}

// -----------------------------------------------------------------------------
// Commit timing
// -----------------------------------------------------------------------------
// A commit in cycle t is pending in t+1..t+lag, reads back and sets its
// status bit from t+lag+1, and slot t+1 is the first to use it. The pattern
// of all ones sends level +1, which gives y = 64 and code 16 with the reset
// banks. The new FFE tap 0 of 255 gives y = 128 and code 32, and the new
// breakpoint 9 (y = 64) gives code 40.
static void test_commit(int pd) {
  driver_t d;
  int      lag      = pd ? DM_TX_BT_PD_LAG : DM_TX_BT_FFE_LAG;
  uint32_t active   = pd ? DM_TX_REG_PD_ACTIVE + 4 * 9 : DM_TX_REG_FFE_ACTIVE_COEF;
  uint32_t shadow   = pd ? DM_TX_REG_PD_SHADOW + 4 * 9 : DM_TX_REG_FFE_SHADOW_COEF;
  uint32_t value    = pd ? 40 : 255;
  int      code_new = pd ? 40 : 32;
  int      irq_bit  = pd ? 4 : 2;
  int      bad = 0, refused = 0;
  char     name[64], detail[128];

  driver_open(&d, LANES);
  apb(&d, 1, DM_TX_REG_ENC_CTRL, DM_TX_BT_SOURCE_PATTERN);
  apb(&d, 1, DM_TX_REG_PATTERN_LO, 0xFFFFFFFFu);
  apb(&d, 1, DM_TX_REG_PATTERN_HI, 0xFFFFFFFFu);
  apb(&d, 1, DM_TX_REG_UPDATE, 1);
  apb(&d, 1, DM_TX_REG_CTRL, 1);
  apb(&d, 1, shadow, value);
  for (int c = 0; c < 20; c++) step(&d);

  int64_t t = d.cycle;
  bad += apb(&d, 1, DM_TX_REG_COMMIT, pd ? 2 : 1);

  // Pending state, refusals, readback, status and codes cycle by cycle
  for (int64_t c = t + 1; c <= t + 30; c++) {
    int      copied  = c >= t + lag + 1;
    uint32_t act     = dm_tx_bt_peek(d.model, active);
    uint32_t irq     = dm_tx_bt_peek(d.model, DM_TX_REG_IRQ_STATUS);
    if (c == t + 2) refused += apb(&d, 1, shadow, value);
    else if (c == t + 3) refused += apb(&d, 1, DM_TX_REG_COMMIT, 3);
    else if (c == t + 4) refused += apb(&d, 1, DM_TX_REG_COMMIT, pd ? 2 : 1);
    else {
      uint32_t status = apb_read(&d, DM_TX_REG_COMMIT_STATUS);
      if ((int)((status >> pd) & 1) != !copied) bad++;
    }
    if ((act == value) != copied || ((irq & (uint32_t)irq_bit) != 0) != copied) bad++;
    int64_t slot = c - DM_TX_BT_LATENCY;
    if (d.out.dac[LANES - 1] != (slot <= t ? 16 : code_new)) bad++;
  }
  bad += apb(&d, 1, shadow, value);

  snprintf(name, sizeof(name), "%s commit timing", pd ? "predistortion" : "FFE");
  snprintf(detail, sizeof(detail), "lag %d, %d mismatches, %d of 3 refused while pending", lag, bad,
           refused);
  check(bad == 0 && refused == 3, name, detail);
  dm_tx_bt_free(d.model);
}

// -----------------------------------------------------------------------------
// Stream input, underflow and stop
// -----------------------------------------------------------------------------
// Data mode from the start s: no beat in s..s+2, a beat of level +1 in s+3,
// an underflow in s+4 and beats of level -3 from s+5. The lane stops in
// s+30, so slot s+16 is the last valid one.
static void test_stream(void) {
  static const int fill[4] = {-48, -16, 48, 16};
  driver_t d;
  int      bad = 0;
  char     detail[96];

  driver_open(&d, LANES);
  apb(&d, 1, DM_TX_REG_CTRL, 1);
  int64_t s = d.cycle;

  for (int64_t c = s; c < s + 50; c++) {
    int64_t  v  = c - DM_TX_BT_LATENCY;
    uint32_t st = dm_tx_bt_peek(d.model, DM_TX_REG_STATUS);
    uint32_t uf = dm_tx_bt_peek(d.model, DM_TX_REG_UNDERFLOWS);
    uint32_t irq = dm_tx_bt_peek(d.model, DM_TX_REG_IRQ_STATUS);

    d.in.tvalid = c >= s + 3 && c != s + 4;
    for (int w = 0; w < DM_TX_BT_TDATA_WORDS; w++) d.in.tdata[w] = c == s + 3 ? 0xFFFFFFFFu : 0;
    if (c == s + 29) apb(&d, 1, DM_TX_REG_CTRL, 0);
    else step(&d);

    if (d.out.tready != (c < s + 30)) bad++;
    if (((st >> 1) & 1) != (uint32_t)(c >= s + 4 && c <= s + 30)) bad++;
    if (uf != (c >= s + 6) || (irq & 1) != (c >= s + 6)) bad++;
    for (int p = 0; p < LANES; p++) {
      int expect = 0;
      if (v == s + 3) expect = 16;
      else if (v == s + 4) expect = fill[p & 3];
      else if (v >= s + 5 && v <= s + 16) expect = -48;
      if (d.out.dac[p] != expect) bad++;
    }
  }
  snprintf(detail, sizeof(detail), "50 cycles, %d mismatches", bad);
  check(bad == 0, "start, underflow fill and count, stop", detail);
  dm_tx_bt_free(d.model);
}

// -----------------------------------------------------------------------------
// Resets
// -----------------------------------------------------------------------------
// A commit pending when rst_n falls is copied at the end of the first cycle
// with rst_n low, a commit during rst_n is refused, and presetn clears irq,
// LANE_EN and the banks.
static void test_resets(void) {
  driver_t d;
  int      bad = 0;
  char     detail[96];

  driver_open(&d, LANES);
  apb(&d, 1, DM_TX_REG_IRQ_ENABLE, 2);
  apb(&d, 1, DM_TX_REG_CTRL, 1);
  apb(&d, 1, DM_TX_REG_FFE_SHADOW_COEF, 100);
  int64_t t = d.cycle;
  apb(&d, 1, DM_TX_REG_COMMIT, 1);
  step(&d);
  step(&d);
  d.in.rst_n = 0;
  step(&d);                                 // cycle t + 3, rst_n low
  if (dm_tx_bt_peek(d.model, DM_TX_REG_FFE_ACTIVE_COEF) != 100) bad++;
  if (dm_tx_bt_peek(d.model, DM_TX_REG_COMMIT_STATUS) != 0) bad++;
  if (dm_tx_bt_peek(d.model, DM_TX_REG_IRQ_STATUS) != 2) bad++;
  if (d.out.irq) bad++;
  if (!apb(&d, 1, DM_TX_REG_COMMIT, 2) || d.out.irq) bad++;
  step(&d);                                 // cycle t + 5, irq from the status bit
  if (!d.out.irq || d.cycle != t + 6) bad++;
  if (dm_tx_bt_peek(d.model, DM_TX_REG_CTRL) != 1) bad++;
  d.in.rst_n = 1;

  d.in.presetn = 0;
  step(&d);
  if (d.out.pready || !d.out.irq) bad++;
  step(&d);
  if (d.out.irq) bad++;
  d.in.presetn = 1;
  if (dm_tx_bt_peek(d.model, DM_TX_REG_CTRL) != 0 || dm_tx_bt_peek(d.model, DM_TX_REG_IRQ_STATUS) != 0 ||
      dm_tx_bt_peek(d.model, DM_TX_REG_FFE_ACTIVE_COEF) != 128 ||
      dm_tx_bt_peek(d.model, DM_TX_REG_PRBS_SEED) != 0x7FFFFFFFu)
    bad++;

  snprintf(detail, sizeof(detail), "%d mismatches", bad);
  check(bad == 0, "commit across rst_n, presetn reset", detail);
  dm_tx_bt_free(d.model);
}

// -----------------------------------------------------------------------------
// DAC model
// -----------------------------------------------------------------------------
// Levels of the reset FFE set (codes -48, -16, +16, +48), uncorrected and
// through the fitted table, and the deviation from y / 4 of the static output
// over a PRBS31 run of the lane model with the fitted table committed.
static void test_dac(void) {
  dm_dac_t dac;
  int      table[DM_DAC_POINTS];
  double   raw[4], fixed[4];
  char     detail[128];

  dm_dac_init(&dac, DM_DAC_COMPRESSION, DM_DAC_BOW, DM_DAC_RANDOM_LSB, DM_DAC_SEED);
  dm_dac_fit(&dac, table);
  for (int i = 0; i < 4; i++) {
    int y    = 64 * (2 * i - 3);
    raw[i]   = dm_dac_out_static(&dac, (y + 2) >> 2);
    fixed[i] = dm_dac_out_static(&dac, dm_tx_bt_predist(table, y));
  }
  double rlm_raw = dm_dac_rlm(raw), rlm_fixed = dm_dac_rlm(fixed);
  snprintf(detail, sizeof(detail), "RLM %.4f uncorrected, %.4f fitted", rlm_raw, rlm_fixed);
  check(rlm_raw < 0.98 && rlm_fixed >= 0.98, "DAC ratio level mismatch", detail);

  int bad = 0;
  for (int i = 0; i < DM_DAC_POINTS; i++)
    if (table[i] < -256 || table[i] > 255) bad++;
  dm_dac_t ideal;
  dm_dac_ideal(&ideal);
  for (int code = -128; code < 128; code++)
    if (dm_dac_out(&ideal, code) != code) bad++;
  check(bad == 0, "ideal DAC and table range", "256 codes, 17 entries");

  // PRBS31 with a three-tap set, through the fitted table
  static const int coef[DM_TX_BT_TAPS] = {-24, 160, -32, 0, 0, 0, 0, 0};
  driver_t d;
  double   sum = 0.0, peak = 0.0, raw_sum = 0.0, raw_peak = 0.0;
  long     count = 0;
  driver_open(&d, LANES);
  for (int k = 0; k < DM_TX_BT_TAPS; k++) apb(&d, 1, DM_TX_REG_FFE_SHADOW_COEF + 4 * k, (uint32_t)coef[k]);
  apb(&d, 1, DM_TX_REG_FFE_SHADOW_CURSOR, 1);
  for (int i = 0; i < DM_DAC_POINTS; i++) apb(&d, 1, DM_TX_REG_PD_SHADOW + 4 * i, (uint32_t)table[i]);
  apb(&d, 1, DM_TX_REG_COMMIT, 3);
  apb(&d, 1, DM_TX_REG_ENC_CTRL, DM_TX_BT_SOURCE_PRBS);
  apb(&d, 1, DM_TX_REG_UPDATE, 1);
  apb(&d, 1, DM_TX_REG_CTRL, 1);
  for (int c = 0; c < RUN_CYCLES; c++) {
    step(&d);
    if (!dm_tx_bt_out_valid(d.model)) continue;
    for (int p = 0; p < LANES; p++) {
      int    y     = dm_tx_bt_y(d.model, p);
      double error = dm_dac_out_static(&dac, d.out.dac[p]) - y / 4.0;
      double plain = fabs(dm_dac_out_static(&dac, (y + 2) >> 2) - y / 4.0);
      sum += error * error;
      raw_sum += plain * plain;
      count++;
      if (fabs(error) > peak) peak = fabs(error);
      if (plain > raw_peak) raw_peak = plain;
    }
  }
  double rms     = count ? sqrt(sum / count) : 1e9;
  double raw_rms = count ? sqrt(raw_sum / count) : 0.0;
  snprintf(detail, sizeof(detail), "%ld symbols, %.3f LSB rms, %.3f peak (identity %.2f, %.2f)",
           count, rms, peak, raw_rms, raw_peak);
  check(count > 0 && rms <= 0.5 && peak <= 1.0 && raw_peak > 2.0, "fitted table against y / 4", detail);
  dm_tx_bt_free(d.model);
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------
int main(void) {
  test_coding();
  test_prbs(0);
  test_prbs(1);
  static const int middle[DM_TX_BT_TAPS] = {-20, 40, 200, -60, 15, -5, 3, 255};
  static const int edges[DM_TX_BT_TAPS]  = {255, -256, 7, 0, 0, 0, -100, 180};
  test_ffe(2, middle);
  test_ffe(7, edges);
  test_ffe(0, edges);
  test_commit(0);
  test_commit(1);
  test_stream();
  test_resets();
  test_dac();
  if (failures) {
    printf("%d checks failed\nTEST FAILED\n", failures);
    return 1;
  }
  printf("TEST PASSED\n");
  return 0;
}
