// =============================================================================
// test_bt.c : self-test of the bit-true lane model
// =============================================================================
#include "dm_bt.h"
#include "dm_chan.h"
#include "dm_bt_mlse8.h"
#include "dm_dpi.h"
#include "dm_presets.h"
#include "../../sw/dm_lane_regs.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static int failures;
static int checks;

#define CHECK(cond, ...)                            \
  do {                                              \
    checks++;                                       \
    if (!(cond)) {                                  \
      failures++;                                   \
      printf("FAIL %s:%d: ", __FILE__, __LINE__);   \
      printf(__VA_ARGS__);                          \
      printf("\n");                                 \
    }                                               \
  } while (0)

// -----------------------------------------------------------------------------
// Stimulus helpers
// -----------------------------------------------------------------------------
typedef struct {
  dm_bt_t *m;
  int      lanes;
  int      rst_n;
  int      presetn;
  int      tready;
} rig_t;

static void rig_open(rig_t *r, int lanes) {
  memset(r, 0, sizeof(*r));
  r->m = dm_bt_create(lanes);
  r->lanes = lanes;
  r->rst_n = 1;
  r->presetn = 1;
  r->tready = 1;
}

// One cycle with an optional APB access (access < 0 for none)
static int rig_cycle(rig_t *r, const int8_t *sample, int write, int access,
                     uint32_t addr, uint32_t wdata, uint32_t *rdata) {
  uint32_t prdata = 0, mask = 0;
  int err = 0, known = 0;
  dm_bt_begin(r->m, r->rst_n, r->presetn);
  if (access >= 0) dm_bt_apb(r->m, write, addr, wdata, 0xF, &prdata, &mask, &err, &known);
  dm_bt_sample(r->m, sample);
  if (rdata) *rdata = prdata;
  dm_bt_end(r->m, r->tready);
  return err;
}

static void rig_idle(rig_t *r, const int8_t *sample, int n) {
  for (int i = 0; i < n; i++) rig_cycle(r, sample, 0, -1, 0, 0, NULL);
}

static int rig_write(rig_t *r, const int8_t *sample, uint32_t addr, uint32_t wdata) {
  return rig_cycle(r, sample, 1, 1, addr, wdata, NULL);
}

static uint32_t rig_read(rig_t *r, const int8_t *sample, uint32_t addr, int *err) {
  uint32_t value;
  int e = rig_cycle(r, sample, 0, 1, addr, 0, &value);
  if (err) *err = e;
  return value;
}

// -----------------------------------------------------------------------------
// Arithmetic
// -----------------------------------------------------------------------------
static void test_arithmetic(void) {
  // correction: unity, ties toward plus infinity, saturation
  CHECK(dm_bt_correct(37, 0, 512) == 37, "unity");
  CHECK(dm_bt_correct(-128, 0, 512) == -128, "unity negative");
  CHECK(dm_bt_correct(0, 1, 512) == 1, "+0.5 rounds up");
  CHECK(dm_bt_correct(0, -1, 512) == 0, "-0.5 rounds up to 0");
  CHECK(dm_bt_correct(0, -3, 512) == -1, "-1.5 rounds to -1");
  CHECK(dm_bt_correct(10, 0, 256) == 5, "half gain");
  CHECK(dm_bt_correct(11, 0, 256) == 6, "5.5 rounds to 6");
  CHECK(dm_bt_correct(-11, 0, 256) == -5, "-5.5 rounds to -5");
  CHECK(dm_bt_correct(127, 0, 1023) == 127, "saturates high");
  CHECK(dm_bt_correct(-128, -128, 1023) == -128, "saturates low");
  CHECK(dm_bt_correct(100, 20, 600) == 127, "129.4 saturates to 127");
  CHECK(dm_bt_correct(-100, -20, 600) == -128, "-128.4 saturates");
  CHECK(dm_bt_correct(50, -7, 700) == 64, "(93*700+512)>>10 = 64");

  // FFE rounding and saturation
  CHECK(dm_bt_ffe_round(32) == 1, "0.5 up");
  CHECK(dm_bt_ffe_round(31) == 0, "0.48 down");
  CHECK(dm_bt_ffe_round(-32) == 0, "-0.5 up to 0");
  CHECK(dm_bt_ffe_round(-33) == -1, "-0.52 to -1");
  CHECK(dm_bt_ffe_round(-96) == -1, "-1.5 to -1");
  CHECK(dm_bt_ffe_round(32703) == 511, "510.98");
  CHECK(dm_bt_ffe_round(32704) == 511, "511.0 rounds to 511");
  CHECK(dm_bt_ffe_round(32736) == 511, "511.5 saturates");
  CHECK(dm_bt_ffe_round(-32768) == -512, "-512");
  CHECK(dm_bt_ffe_round(-32769) == -512, "below -512 saturates");
  CHECK(dm_bt_ffe_round(-2000000) == -512, "far below");

  // slicer, default thresholds and margin
  int rel;
  CHECK(dm_bt_slice(128, -128, 0, 128, 16, &rel) == 3 && rel == 0, "on hi");
  CHECK(dm_bt_slice(127, -128, 0, 128, 16, &rel) == 2 && rel == 0, "below hi");
  CHECK(dm_bt_slice(0, -128, 0, 128, 16, &rel) == 2 && rel == 0, "on mid");
  CHECK(dm_bt_slice(-1, -128, 0, 128, 16, &rel) == 1 && rel == 0, "below mid");
  CHECK(dm_bt_slice(-128, -128, 0, 128, 16, &rel) == 1 && rel == 0, "on lo");
  CHECK(dm_bt_slice(-129, -128, 0, 128, 16, &rel) == 0 && rel == 0, "below lo");
  CHECK(dm_bt_slice(64, -128, 0, 128, 16, &rel) == 2 && rel == 1, "middle");
  CHECK(dm_bt_slice(16, -128, 0, 128, 16, &rel) == 2 && rel == 1, "margin exact");
  CHECK(dm_bt_slice(15, -128, 0, 128, 16, &rel) == 2 && rel == 0, "margin less one");
  CHECK(dm_bt_slice(-144, -128, 0, 128, 16, &rel) == 0 && rel == 1, "below lo by margin");
  CHECK(dm_bt_slice(-512, -128, 0, 128, 16, &rel) == 0 && rel == 1, "bottom");
  CHECK(dm_bt_slice(128, -128, 0, 128, 0, &rel) == 3 && rel == 1, "margin 0");

  // derived thresholds
  int lo, mid, hi;
  dm_bt_derived_thresholds(64, &lo, &mid, &hi);
  CHECK(lo == -128 && mid == 0 && hi == 128, "L=64");
  dm_bt_derived_thresholds(255, &lo, &mid, &hi);
  CHECK(lo == -510 && hi == 510, "L=255");
  dm_bt_derived_thresholds(256, &lo, &mid, &hi);
  CHECK(lo == -512 && hi == 511, "L=256 saturates high only");
  dm_bt_derived_thresholds(511, &lo, &mid, &hi);
  CHECK(lo == -512 && hi == 511, "L=511");
  dm_bt_derived_thresholds(0, &lo, &mid, &hi);
  CHECK(lo == 0 && mid == 0 && hi == 0, "L=0");

  // Gray table, (MSB << 1) | LSB
  CHECK(dm_bt_gray(0) == 0 && dm_bt_gray(1) == 1 && dm_bt_gray(2) == 3 && dm_bt_gray(3) == 2,
        "gray");
}

// -----------------------------------------------------------------------------
// Pass-through and the FFE
// -----------------------------------------------------------------------------
static void fill_ramp(int8_t *s, int lanes, int64_t v) {
  for (int p = 0; p < lanes; p++) s[p] = (int8_t)(((v * 7 + p * 3) % 200) - 100);
}

static void test_passthrough(void) {
  rig_t r;
  int8_t s[DM_BT_LANES_MAX];
  int16_t y[DM_BT_LANES_MAX];
  int64_t v;
  rig_open(&r, 64);

  for (int c = 0; c < 30; c++) {
    fill_ramp(s, 64, c);
    dm_bt_begin(r.m, 1, 1);
    if (c >= 9) {
      CHECK(dm_bt_ffe_out(r.m, &v, y) == 1, "ffe_out valid at %d", c);
      CHECK(v == c - 9, "ffe_out vector");
      int8_t x[DM_BT_LANES_MAX];
      fill_ramp(x, 64, v);
      int bad = 0;
      for (int p = 0; p < 64; p++) bad |= y[p] != 4 * x[p];
      CHECK(!bad, "identity FFE gives y = 4c");
    } else {
      CHECK(dm_bt_ffe_out(r.m, &v, y) == 0, "ffe_out invalid before 9");
    }
    dm_bt_sample(r.m, s);
    dm_bt_end(r.m, 1);
  }
  dm_bt_free(r.m);
}

static void test_cursor(void) {
  rig_t r;
  int8_t s[DM_BT_LANES_MAX];
  int16_t y[DM_BT_LANES_MAX];
  int lanes = 32;
  rig_open(&r, lanes);

  // coef[0] = 256 with cursor 5 reaches five samples later
  rig_write(&r, NULL, DM_SHADOW_CURSOR, 5);
  int64_t t = dm_bt_cycle(r.m) + 1;
  rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_COMMIT);
  for (int c = 0; c < 20; c++) {
    fill_ramp(s, lanes, dm_bt_cycle(r.m) + 1);
    rig_cycle(&r, s, 0, -1, 0, 0, NULL);
  }
  int8_t cur[DM_BT_LANES_MAX], nxt[DM_BT_LANES_MAX];
  int64_t v = t + 2;
  fill_ramp(cur, lanes, v);
  fill_ramp(nxt, lanes, v + 1);
  CHECK(dm_bt_vector_y(r.m, v, y), "vector computed");
  CHECK(y[0] == 4 * cur[5], "cursor 5 position 0");
  CHECK(y[26] == 4 * cur[31], "cursor 5 position 26");
  CHECK(y[27] == 4 * nxt[0], "cursor 5 reaches the next vector");
  CHECK(y[31] == 4 * nxt[4], "cursor 5 position 31");

  // the vector before the commit boundary keeps the identity set
  int8_t before[DM_BT_LANES_MAX];
  fill_ramp(before, lanes, v - 1);
  CHECK(dm_bt_vector_y(r.m, v - 1, y) && y[0] == 4 * before[0], "old set on vector t+1");

  // coef[31] = 256 with cursor 0 reaches 31 samples back
  rig_write(&r, NULL, DM_SHADOW_COEF(0), 0);
  rig_write(&r, NULL, DM_SHADOW_COEF(31), 0x100);
  rig_write(&r, NULL, DM_SHADOW_CURSOR, 0);
  t = dm_bt_cycle(r.m) + 1;
  rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_COMMIT);
  for (int c = 0; c < 10; c++) {
    fill_ramp(s, lanes, dm_bt_cycle(r.m) + 1);
    rig_cycle(&r, s, 0, -1, 0, 0, NULL);
  }
  v = t + 2;
  int8_t prev[DM_BT_LANES_MAX];
  fill_ramp(prev, lanes, v - 1);
  fill_ramp(cur, lanes, v);
  CHECK(dm_bt_vector_y(r.m, v, y), "computed");
  CHECK(y[0] == 4 * prev[1], "tap 31 position 0 reaches back 31");
  CHECK(y[31] == 4 * cur[0], "tap 31 position 31");

  // a negative full-scale tap saturates: -512 * -128 * ... is large
  rig_write(&r, NULL, DM_SHADOW_COEF(31), 0);
  for (int k = 0; k < 32; k++) rig_write(&r, NULL, DM_SHADOW_COEF(k), 0x200);
  t = dm_bt_cycle(r.m) + 1;
  rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_COMMIT);
  memset(s, -128, sizeof(s));
  rig_idle(&r, s, 8);
  CHECK(dm_bt_vector_y(r.m, t + 4, y) && y[5] == 511, "sum 32*-512*-128 saturates to 511");
  memset(s, 127, sizeof(s));
  rig_idle(&r, s, 8);
  CHECK(dm_bt_vector_y(r.m, dm_bt_cycle(r.m) - 3, y) && y[5] == -512, "saturates to -512");

  // readback of a negative tap is sign-extended
  uint32_t value = rig_read(&r, NULL, DM_ACTIVE_COEF(3), NULL);
  CHECK(value == 0xFFFFFE00u, "active tap reads sign-extended, got %08x", value);
  dm_bt_free(r.m);
}

// Random sets and commits against the filter equation on a flat sample array
static void test_ffe_random(void) {
  enum { LANES = 64, VECTORS = 300 };
  static int8_t flat[VECTORS * LANES];
  static int16_t coef_of[VECTORS][32];
  static int cursor_of[VECTORS];
  int16_t set[32] = {256};
  int cursor = 0;
  int16_t y[DM_BT_LANES_MAX];
  uint32_t seed = 12345;
  rig_t r;
  rig_open(&r, LANES);

  for (int v = 0; v < VECTORS; v++) {
    for (int i = 0; i < 2 && v + 2 + i < VECTORS; i++) {
      memcpy(coef_of[v + 2 + i], set, sizeof(set));
      cursor_of[v + 2 + i] = cursor;
    }
    if (v < 2) {
      memcpy(coef_of[v], set, sizeof(set));
      cursor_of[v] = cursor;
    }
    for (int p = 0; p < LANES; p++) {
      seed = seed * 1664525u + 1013904223u;
      flat[v * LANES + p] = (int8_t)(seed >> 24);
    }
    dm_bt_begin(r.m, 1, 1);
    seed = seed * 1664525u + 1013904223u;
    int action = (int)(seed >> 28);
    uint32_t prdata, mask;
    int err, known;
    if (action < 8) {
      int index = (int)(seed >> 8) % 33;
      int data = (int)((seed >> 12) & 0x3FF);
      if (action < 2) data = index == cursor ? 0x100 : (int)((seed >> 12) & 0x3F) - 32;
      if (index == 32) data &= 31;
      dm_bt_apb(r.m, 1, index == 32 ? DM_SHADOW_CURSOR : DM_SHADOW_COEF(index),
                (uint32_t)data, 0xF, &prdata, &mask, &err, &known);
    } else if (action < 10) {
      dm_bt_apb(r.m, 1, DM_COEF_CMD, DM_COEF_CMD_COMMIT, 0xF, &prdata, &mask, &err, &known);
      cursor = dm_bt_bank(r.m, 1, set);
      if (v + 2 < VECTORS) {
        memcpy(coef_of[v + 2], set, sizeof(set));
        cursor_of[v + 2] = cursor;
      }
    }
    dm_bt_sample(r.m, &flat[v * LANES]);
    dm_bt_end(r.m, 1);
    // the commit's set holds from v + 2 on
    if (action >= 8 && action < 10)
      for (int w = v + 3; w < VECTORS; w++) {
        memcpy(coef_of[w], set, sizeof(set));
        cursor_of[w] = cursor;
      }

    int64_t u = v - 1;
    if (u < 0) continue;
    CHECK(dm_bt_vector_y(r.m, u, y), "vector %lld computed", (long long)u);
    int bad = -1;
    for (int p = 0; p < LANES && bad < 0; p++) {
      int64_t n = u * LANES + p;
      int32_t sum = 0;
      for (int k = 0; k < 32; k++) {
        int64_t at = n + cursor_of[u] - k;
        if (at >= 0 && at < (int64_t)VECTORS * LANES && at < (u + 2) * LANES)
          sum += coef_of[u][k] * flat[at];
      }
      int expect = (sum + 32) >> 6;
      expect = expect > 511 ? 511 : expect < -512 ? -512 : expect;
      if (y[p] != expect) bad = p;
    }
    CHECK(bad < 0, "random FFE vector %lld position %d", (long long)u, bad);
  }
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// Ingress alignment and correction
// -----------------------------------------------------------------------------
static void test_ingress(void) {
  rig_t r;
  int8_t s[DM_BT_LANES_MAX], c[DM_BT_LANES_MAX];
  int lanes = 64;
  rig_open(&r, lanes);

  // slice 3 aligned with offset 5 and gain 1.5, applied from vector t + 2
  rig_write(&r, NULL, DM_INGRESS_SLICE(3), DM_INGRESS_SLICE_ALIGN | (768u << 16) | 5u);
  int64_t t = dm_bt_cycle(r.m) + 1;
  rig_write(&r, NULL, DM_UPDATE, DM_UPDATE_APPLY);
  for (int i = 0; i < 6; i++) {
    fill_ramp(s, lanes, dm_bt_cycle(r.m) + 1);
    rig_cycle(&r, s, 0, -1, 0, 0, NULL);
  }
  int8_t raw[DM_BT_LANES_MAX], rawp[DM_BT_LANES_MAX];
  fill_ramp(raw, lanes, t + 1);
  CHECK(dm_bt_vector_ingress(r.m, t + 1, c) && c[3] == raw[3], "vector t+1 unchanged");
  fill_ramp(raw, lanes, t + 2);
  fill_ramp(rawp, lanes, t + 1);
  dm_bt_vector_ingress(r.m, t + 2, c);
  CHECK(c[3] == dm_bt_correct(rawp[3], 5, 768), "aligned slice takes the previous vector");
  CHECK(c[35] == dm_bt_correct(rawp[35], 5, 768), "every position of slice 3");
  CHECK(c[4] == raw[4], "other slices untouched");
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// Loss of signal
// -----------------------------------------------------------------------------
// LOS changes in cycle v + 9 for a window ending with vector v
#define LOS_SHOWS 9

static void los_step(rig_t *r, int amplitude, int *los_seen, int64_t *vector) {
  int8_t s[DM_BT_LANES_MAX];
  for (int p = 0; p < r->lanes; p++) s[p] = (int8_t)((p & 1) ? amplitude : -amplitude);
  dm_bt_begin(r->m, r->rst_n, r->presetn);
  *los_seen = dm_bt_los(r->m);
  *vector = dm_bt_cycle(r->m) - LOS_SHOWS;
  dm_bt_sample(r->m, s);
  dm_bt_end(r->m, 1);
}

static void test_los(void) {
  rig_t r;
  int los;
  int64_t last;
  rig_open(&r, 64);

  // windows of 2 vectors, assert after 2 low, release after 3 high
  rig_write(&r, NULL, DM_LOS_TIME, (3u << 16) | (2u << 8) | 1u);
  rig_write(&r, NULL, DM_LOS_THRESH, (8u << 8) | 4u);
  r.rst_n = 0;
  rig_idle(&r, NULL, 2);
  r.rst_n = 1;
  int64_t first = dm_bt_cycle(r.m) + 1;

  // mean |c| of 8 is high: the third window ends with vector first + 5
  int64_t release = -1;
  for (int i = 0; i < 20; i++) {
    los_step(&r, 8, &los, &last);
    if (!los && release < 0) release = last;
  }
  CHECK(release == first + 5, "released after window 3, last vector %lld", (long long)release - first);

  // mean 7 is neither low nor high, then mean 3 is low twice
  for (int i = 0; i < 10; i++) los_step(&r, 7, &los, &last);
  CHECK(!los, "no change between the levels");
  int64_t start = dm_bt_cycle(r.m) + 1;
  int64_t assert_at = -1;
  for (int i = 0; i < 12 + LOS_SHOWS; i++) {
    los_step(&r, 3, &los, &last);
    if (los && assert_at < 0) assert_at = last;
  }
  // windows run on without gaps: the one holding start + 1 is the first low one
  int64_t aligned = first + ((start - first + 1) / 2) * 2;
  CHECK(assert_at == aligned + 3, "asserted after two low windows, %lld vs %lld",
        (long long)(assert_at - first), (long long)(aligned + 3 - first));

  // a count of 0 acts as 1
  rig_write(&r, NULL, DM_LOS_TIME, 1u);
  for (int i = 0; i < 8 + LOS_SHOWS; i++) los_step(&r, 9, &los, &last);
  CHECK(!los, "released after one high window");

  // rst_n asserts LOS again
  r.rst_n = 0;
  los_step(&r, 9, &los, &last);
  los_step(&r, 9, &los, &last);
  CHECK(los, "asserted from rst_n");
  dm_bt_free(r.m);

  // LOW above HIGH: a window is both, and the runs count apart
  rig_open(&r, 32);
  rig_write(&r, NULL, DM_LOS_THRESH, (8u << 8) | 20u);
  rig_write(&r, NULL, DM_LOS_TIME, (2u << 16) | (3u << 8) | 0u);
  r.rst_n = 0;
  rig_idle(&r, NULL, 1);
  r.rst_n = 1;
  first = dm_bt_cycle(r.m) + 1;
  release = -1;
  int64_t reassert = -1;
  for (int i = 0; i < 30; i++) {
    los_step(&r, 10, &los, &last);
    if (!los && release < 0) release = last;
    if (los && release >= 0 && reassert < 0) reassert = last;
  }
  CHECK(release == first + 1, "released after two windows of one, %lld", (long long)(release - first));
  CHECK(reassert == first + 2, "low run of three reasserts, %lld", (long long)(reassert - first));
  dm_bt_free(r.m);

  // presetn in cycle f + 5 reaches the window that starts with vector f, and
  // presetn in cycle f + 6 only the next one
  static const int preset_at[2] = {5, 6};
  static const int release_after[2] = {44 + 255, 48 + 255};
  for (int k = 0; k < 2; k++) {
    rig_open(&r, 32);
    rig_write(&r, NULL, DM_LOS_THRESH, (56u << 8) | 77u);
    rig_write(&r, NULL, DM_LOS_TIME, (252u << 16) | (182u << 8) | 2u);
    r.rst_n = 0;
    rig_idle(&r, NULL, 1);
    r.rst_n = 1;
    first = dm_bt_cycle(r.m) + 1;
    for (int i = 0; i < 44 + preset_at[k]; i++) los_step(&r, 60, &los, &last);
    CHECK(los, "still asserted under the old counts");

    r.presetn = 0;
    los_step(&r, 60, &los, &last);
    r.presetn = 1;
    release = -1;
    for (int i = 0; i < 320; i++) {
      los_step(&r, 60, &los, &last);
      if (!los && release < 0) release = last;
    }
    CHECK(release == first + release_after[k], "presetn in cycle f + %d, release %lld",
          preset_at[k], (long long)(release - first));
    dm_bt_free(r.m);
  }
}

// -----------------------------------------------------------------------------
// Precoding inverse and carry
// -----------------------------------------------------------------------------
static const int8_t level_sample[4] = {-64, -16, 16, 64};

static void test_precode(void) {
  rig_t r;
  int lanes = 32;
  int8_t s[DM_BT_LANES_MAX];
  uint32_t tdata[DM_BT_TDATA_WORDS], rel[DM_BT_TUSER_WORDS];
  rig_open(&r, lanes);
  rig_write(&r, NULL, DM_DP_CTRL, DM_DP_CTRL_PRECODE_EN);
  rig_write(&r, NULL, DM_UPDATE, DM_UPDATE_APPLY);
  r.rst_n = 0;
  rig_idle(&r, NULL, 3);
  r.rst_n = 1;
  int64_t first = dm_bt_cycle(r.m) + 1;

  // symbols 3, 2, 1, 0 repeating, and one unreliable symbol at position 7
  for (int i = 0; i < 4; i++) {
    for (int p = 0; p < lanes; p++) s[p] = level_sample[3 - (p & 3)];
    if (i == 1) s[7] = 0;
    rig_cycle(&r, s, 0, -1, 0, 0, NULL);
  }
  rig_idle(&r, NULL, 12);

  CHECK(dm_bt_vector_beat(r.m, first, tdata, rel, NULL), "first vector decoded");
  // position 0: s=3, carry 0 after rst_n, g=3 -> Gray 10
  CHECK((tdata[0] & 3) == 2, "carry starts at 0, got %u", tdata[0] & 3);
  // position 1: s=2, prev 3 -> g=1 -> Gray 01
  CHECK((tdata[0] >> 2 & 3) == 1, "g = 5 mod 4");
  // position 4: s=3, prev 0 -> g=3
  CHECK((tdata[0] >> 8 & 3) == 2, "g = 3");
  // position 2: s=1, prev 2 -> 3
  CHECK((tdata[0] >> 4 & 3) == 2, "g = 3 at 2");
  CHECK(rel[0] == 0xFFFFFFFFu, "all reliable");

  CHECK(dm_bt_vector_beat(r.m, first + 1, tdata, rel, NULL), "second vector");
  // position 0: s=3, carried s=0 from the last position of the previous vector
  CHECK((tdata[0] & 3) == 2, "carry across vectors");
  // position 7 has y=0: on the middle threshold, unreliable, decides 2
  // g[7] = (2 + s[6]=1) = 3 and g[8] = (3 + 2) mod 4 = 1
  CHECK((tdata[0] >> 14 & 3) == 2, "g[7]");
  CHECK((tdata[0] >> 16 & 3) == 1, "g[8]");
  CHECK(rel[0] == ~(3u << 7), "flags 7 and 8 cleared, got %08x", rel[0]);
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// PRBS31
// -----------------------------------------------------------------------------
typedef struct {
  uint8_t bit[64];
  int64_t k;
} prbs_gen_t;

// Fibonacci register on b[k] = b[k-31] xor b[k-28], kept as a ring
static int prbs_next(prbs_gen_t *g) {
  int b = g->bit[(g->k - 31) & 63] ^ g->bit[(g->k - 28) & 63];
  g->bit[g->k & 63] = (uint8_t)b;
  g->k++;
  return b;
}

static void prbs_seed(prbs_gen_t *g) {
  memset(g, 0, sizeof(*g));
  for (int i = 0; i < 31; i++) g->bit[i] = (uint8_t)((0x5A5A1234u >> i) & 1);
  g->k = 31;
}

static const int gray_to_level[4] = {0, 1, 3, 2};

static void prbs_vector_samples(prbs_gen_t *g, int8_t *s, int lanes) {
  for (int p = 0; p < lanes; p++) {
    int lsb = prbs_next(g);
    int msb = prbs_next(g);
    s[p] = level_sample[gray_to_level[(msb << 1) | lsb]];
  }
}

static void test_prbs(void) {
  rig_t r;
  int lanes = 224;
  int8_t s[DM_BT_LANES_MAX];
  prbs_gen_t g;
  rig_open(&r, lanes);
  prbs_seed(&g);

  rig_write(&r, NULL, DM_CTRL, DM_CTRL_PRBS_EN | DM_CTRL_LANE_EN | DM_CTRL_HOST_LOCK);
  rig_write(&r, NULL, DM_PRBS_CFG, 10);
  r.rst_n = 0;
  rig_idle(&r, NULL, 2);
  r.rst_n = 1;
  int64_t first = dm_bt_cycle(r.m) + 1;
  for (int i = 0; i < 100; i++) {
    prbs_vector_samples(&g, s, lanes);
    rig_cycle(&r, s, 0, -1, 0, 0, NULL);
  }
  // vectors first and first+1: the first is predicted from a zero history, so
  // it is not clean; the two after it are, and lock comes after the third
  int64_t now = dm_bt_cycle(r.m);
  int64_t decoded = now - 66;
  int64_t locked_vectors = decoded - (first + 3) + 1;
  CHECK(dm_bt_prbs_locked(r.m), "locked");
  CHECK(dm_bt_prbs_errors(r.m) == 0, "no errors, got %u", dm_bt_prbs_errors(r.m));
  CHECK((int64_t)dm_bt_prbs_beats(r.m) == locked_vectors, "beats %u expected %lld",
        dm_bt_prbs_beats(r.m), (long long)locked_vectors);

  // three symbol errors in one vector: each flips one or two bits
  prbs_vector_samples(&g, s, lanes);
  int8_t good[DM_BT_LANES_MAX];
  memcpy(good, s, sizeof(good));
  s[10] = level_sample[0] == s[10] ? level_sample[3] : level_sample[0];
  rig_cycle(&r, s, 0, -1, 0, 0, NULL);
  uint32_t before = dm_bt_prbs_errors(r.m);
  for (int i = 0; i < 70; i++) {
    prbs_vector_samples(&g, s, lanes);
    rig_cycle(&r, s, 0, -1, 0, 0, NULL);
  }
  uint32_t got = dm_bt_prbs_errors(r.m) - before;
  CHECK(got == 1 || got == 2, "one symbol error costs 1 or 2 bits, got %u", got);
  CHECK(dm_bt_prbs_locked(r.m), "still locked below burst");

  // a burst of 16 symbol errors unlocks, then it relocks after 2 clean vectors
  prbs_vector_samples(&g, s, lanes);
  for (int p = 0; p < 16; p++) s[20 + p] = (int8_t)(-s[20 + p]);
  rig_cycle(&r, s, 0, -1, 0, 0, NULL);
  int64_t burst = dm_bt_cycle(r.m);
  for (int i = 0; i < 62; i++) {
    prbs_vector_samples(&g, s, lanes);
    rig_cycle(&r, s, 0, -1, 0, 0, NULL);
  }
  CHECK(dm_bt_cycle(r.m) - 62 == burst, "burst vector at the checker");
  CHECK(dm_bt_prbs_locked(r.m), "lock shown until cycle v + 66");
  for (int i = 0; i < 2; i++) {
    prbs_vector_samples(&g, s, lanes);
    rig_cycle(&r, s, 0, -1, 0, 0, NULL);
  }
  CHECK(dm_bt_prbs_locked(r.m), "lock shown until cycle v + 66");
  prbs_vector_samples(&g, s, lanes);
  rig_cycle(&r, s, 0, -1, 0, 0, NULL);
  CHECK(dm_bt_prbs_locked(r.m) == 0, "unlocked by burst");
  rig_idle(&r, NULL, 0);
  for (int i = 0; i < 4; i++) {
    prbs_vector_samples(&g, s, lanes);
    rig_cycle(&r, s, 0, -1, 0, 0, NULL);
  }
  // burst+1 sees the corrupted history, burst+2 and +3 are clean
  CHECK(dm_bt_prbs_locked(r.m), "relocked after two clean vectors");

  // clearing PRBS_EN unlocks and holds
  rig_write(&r, NULL, DM_CTRL, DM_CTRL_LANE_EN | DM_CTRL_HOST_LOCK);
  for (int i = 0; i < 80; i++) {
    prbs_vector_samples(&g, s, lanes);
    rig_cycle(&r, s, 0, -1, 0, 0, NULL);
  }
  CHECK(dm_bt_prbs_locked(r.m) == 0, "held unlocked");
  uint32_t beats = dm_bt_prbs_beats(r.m);
  rig_write(&r, NULL, DM_PRBS_CTRL, DM_PRBS_CTRL_CLEAR);
  rig_idle(&r, NULL, 1);
  CHECK(dm_bt_prbs_beats(r.m) == 0 && beats != 0, "clear");
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// PRBS31 on an all-zero stream
// -----------------------------------------------------------------------------
// The lock after vector v shows in cycle v + 66, its count in cycle v + 67
#define PRBS_LOCK_SHOWS  66
#define PRBS_COUNT_SHOWS 67
#define PRBS_RUN         1024

typedef struct {
  rig_t   *r;
  int64_t  base;
  int      lock[PRBS_RUN];
  int      counted[PRBS_RUN];
  uint32_t errors[PRBS_RUN];
  int      write;
  uint32_t addr;
  uint32_t wdata;
  int64_t  bad_at;
  int      bad_lock;
  uint32_t bad_errors;
  uint32_t bad_beats;
} prbs_run_t;

// The run starts with the next vector, and every vector from then on must go
// through prbs_send with its expected outcome.
static void prbs_run_open(prbs_run_t *run, rig_t *r) {
  memset(run, 0, sizeof(*run));
  run->r = r;
  run->base = dm_bt_cycle(r->m) + 1;
  run->bad_at = -1;
}

static void prbs_send(prbs_run_t *run, const int8_t *s, int lock_after, int counted,
                      uint32_t errors) {
  dm_bt_t *m = run->r->m;
  dm_bt_begin(m, run->r->rst_n, run->r->presetn);
  int64_t t = dm_bt_cycle(m);
  int64_t n = t - run->base;
  if (n < 0 || n >= PRBS_RUN) {
    CHECK(0, "PRBS run slot %lld", (long long)n);
    dm_bt_end(m, run->r->tready);
    return;
  }
  run->lock[n] = lock_after;
  run->counted[n] = counted;
  run->errors[n] = errors;

  // outputs of cycle t
  int lock = n >= PRBS_LOCK_SHOWS ? run->lock[n - PRBS_LOCK_SHOWS] : 0;
  uint32_t beats = 0, sum = 0;
  for (int64_t k = 0; k <= n - PRBS_COUNT_SHOWS; k++) {
    beats += (uint32_t)run->counted[k];
    sum += run->counted[k] ? run->errors[k] : 0;
  }
  int seen_lock = dm_bt_prbs_locked(m);
  uint32_t seen_errors = dm_bt_prbs_errors(m);
  uint32_t seen_beats = dm_bt_prbs_beats(m);
  if ((seen_lock != lock || seen_errors != sum || seen_beats != beats) && run->bad_at < 0) {
    run->bad_at = n;
    run->bad_lock = seen_lock;
    run->bad_errors = seen_errors;
    run->bad_beats = seen_beats;
  }

  // pending register write
  if (run->write) {
    uint32_t prdata = 0, mask = 0;
    int err = 0, known = 0;
    dm_bt_apb(m, 1, run->addr, run->wdata, 0xF, &prdata, &mask, &err, &known);
    run->write = 0;
  }
  dm_bt_sample(m, s);
  dm_bt_end(m, run->r->tready);
}

static void prbs_run_check(prbs_run_t *run, const char *what) {
  CHECK(run->bad_at < 0, "%s: first mismatch in cycle base + %lld, lock %d errors %u beats %u",
        what, (long long)run->bad_at, run->bad_lock, run->bad_errors, run->bad_beats);
  run->bad_at = -1;
}

// Reference bits of one vector that is not sent, returns its count of 1s
static uint32_t prbs_skip(prbs_gen_t *g, int lanes) {
  uint32_t ones = 0;
  for (int k = 0; k < 2 * lanes; k++) ones += (uint32_t)prbs_next(g);
  return ones;
}

static void bits_to_samples(const uint8_t *bit, int8_t *s, int lanes) {
  for (int p = 0; p < lanes; p++)
    s[p] = level_sample[gray_to_level[(bit[2 * p + 1] << 1) | bit[2 * p]]];
}

static int any_bit(const uint8_t *bit, int n) {
  for (int k = 0; k < n; k++)
    if (bit[k]) return 1;
  return 0;
}

static void test_prbs_zero(void) {
  rig_t r;
  int lanes = 224;
  int8_t s[DM_BT_LANES_MAX], zero[DM_BT_LANES_MAX];
  static prbs_run_t run;
  prbs_gen_t g;
  rig_open(&r, lanes);
  prbs_seed(&g);
  for (int p = 0; p < lanes; p++) zero[p] = level_sample[0];

  rig_write(&r, zero, DM_CTRL, DM_CTRL_PRBS_EN | DM_CTRL_LANE_EN | DM_CTRL_HOST_LOCK);
  rig_write(&r, zero, DM_PRBS_CFG, 0);
  r.rst_n = 0;
  rig_idle(&r, zero, 2);
  r.rst_n = 1;
  prbs_run_open(&run, &r);

  // decoded zeros obey the recurrence from the cleared history
  for (int i = 0; i < 200; i++) prbs_send(&run, zero, 0, 0, 0);
  prbs_run_check(&run, "all-zero stream after rst_n");
  uint32_t tdata[DM_BT_TDATA_WORDS], rel[DM_BT_TUSER_WORDS];
  uint32_t ored = 0;
  int decoded = dm_bt_vector_beat(r.m, run.base + 10, tdata, rel, NULL);
  for (int w = 0; w < 2 * lanes / 32; w++) ored |= tdata[w];
  CHECK(decoded && ored == 0, "zero vector decodes to 0 bits");
  int err = 0;
  uint32_t status = rig_read(&r, zero, DM_STATUS, &err);
  CHECK(!err && !(status & DM_STATUS_PRBS_LOCK), "STATUS.PRBS_LOCK 0 on zeros");
  CHECK(rig_read(&r, zero, DM_PRBS_ERRORS, NULL) == 0, "PRBS_ERRORS 0 on zeros");
  CHECK(rig_read(&r, zero, DM_PRBS_BEATS, NULL) == 0, "PRBS_BEATS 0 on zeros");

  // the first PRBS31 vector meets a zero history, the next two lock
  prbs_run_open(&run, &r);
  for (int i = 0; i < 100; i++) {
    prbs_vector_samples(&g, s, lanes);
    prbs_send(&run, s, i >= 2, i >= 3, 0);
  }
  prbs_run_check(&run, "PRBS31 after zeros");

  // zeros while locked with BURST 0 count every reference 1 and keep the lock
  for (int i = 0; i < 3; i++) prbs_send(&run, zero, 1, 1, prbs_skip(&g, lanes));
  for (int i = 0; i < 80; i++) {
    prbs_vector_samples(&g, s, lanes);
    prbs_send(&run, s, 1, 1, 0);
  }
  prbs_run_check(&run, "zeros while locked, BURST 0");

  // BURST equal to the 1s of the next zero vector unlocks on it
  prbs_gen_t ahead = g;
  for (int i = 0; i < 70; i++) prbs_skip(&ahead, lanes);
  uint32_t ones = prbs_skip(&ahead, lanes);
  run.write = 1;
  run.addr = DM_PRBS_CFG;
  run.wdata = ones;
  for (int i = 0; i < 70; i++) {
    prbs_vector_samples(&g, s, lanes);
    prbs_send(&run, s, 1, 1, 0);
  }
  CHECK(prbs_skip(&g, lanes) == ones, "reference ahead");
  prbs_send(&run, zero, 0, 1, ones);
  for (int i = 0; i < 150; i++) {
    prbs_skip(&g, lanes);
    prbs_send(&run, zero, 0, 0, 0);
  }
  prbs_run_check(&run, "zeros while locked, burst unlock");

  // PRBS31 again locks after two clean vectors
  for (int i = 0; i < 100; i++) {
    prbs_vector_samples(&g, s, lanes);
    prbs_send(&run, s, i >= 2, i >= 3, 0);
  }
  prbs_run_check(&run, "PRBS31 after the burst unlock");
  dm_bt_free(r.m);

  // The seed vector ends in 1 and 30 zeros, which is a state of the sequence.
  // Its bits and those of the two vectors before it are run backwards from
  // that state with b[k] = b[k+31] xor b[k+3].
  enum { SEED_VECTORS = 3 };
  static uint8_t bit[SEED_VECTORS * 2 * DM_BT_LANES_MAX];
  int nbits = SEED_VECTORS * 2 * lanes;
  memset(bit, 0, sizeof(bit));
  bit[nbits - 31] = 1;
  for (int k = nbits - 32; k >= 0; k--) bit[k] = bit[k + 31] ^ bit[k + 3];
  CHECK(any_bit(bit, 28), "first vector not clean from the cleared history");
  memset(&g, 0, sizeof(g));
  for (int k = nbits - 64; k < nbits; k++) g.bit[k & 63] = bit[k];
  g.k = nbits;

  rig_open(&r, lanes);
  rig_write(&r, zero, DM_CTRL, DM_CTRL_PRBS_EN | DM_CTRL_LANE_EN | DM_CTRL_HOST_LOCK);
  r.rst_n = 0;
  rig_idle(&r, zero, 2);
  r.rst_n = 1;
  prbs_run_open(&run, &r);
  for (int i = 0; i < SEED_VECTORS; i++) {
    bits_to_samples(bit + i * 2 * lanes, s, lanes);
    prbs_send(&run, s, i == SEED_VECTORS - 1, 0, 0);
  }
  for (int i = 0; i < 80; i++) {
    prbs_vector_samples(&g, s, lanes);
    prbs_send(&run, s, 1, 1, 0);
  }
  prbs_run_check(&run, "seed vector ending in 1 and 30 zeros");
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// Output stream at the contract edge
// -----------------------------------------------------------------------------
static void test_stream(void) {
  rig_t r;
  int lanes = 32;
  int64_t v;
  int status;
  rig_open(&r, lanes);
  r.rst_n = 0;
  rig_idle(&r, NULL, 2);
  r.rst_n = 1;
  int64_t first = dm_bt_cycle(r.m) + 1;
  rig_write(&r, NULL, DM_CTRL, DM_CTRL_LANE_EN | DM_CTRL_OUT_EN);
  rig_idle(&r, NULL, 62);

  // the first vector leaves 63 cycles after it is presented, with the gap bit
  dm_bt_begin(r.m, 1, 1);
  CHECK(dm_bt_cycle(r.m) == first + 63, "cycle");
  CHECK(dm_bt_port(r.m, &v, &status, NULL, NULL) && v == first, "first beat %lld", (long long)v);
  CHECK(status == DM_BT_BEAT_GAP, "gap and no lock, got %d", status);
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);
  dm_bt_begin(r.m, 1, 1);
  CHECK(dm_bt_port(r.m, &v, &status, NULL, NULL) && v == first + 1 && status == 0, "second");
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);

  // four stall cycles fill the FIFO to 5 without a drop
  for (int i = 0; i < 4; i++) {
    dm_bt_begin(r.m, 1, 1);
    dm_bt_sample(r.m, NULL);
    dm_bt_end(r.m, 0);
  }
  dm_bt_begin(r.m, 1, 1);
  CHECK(dm_bt_occupancy(r.m) == 5, "occupancy 5, got %d", dm_bt_occupancy(r.m));
  CHECK(dm_bt_out_drops(r.m) == 0, "no drop within the contract");
  int64_t head = -1;
  dm_bt_port(r.m, &head, NULL, NULL, NULL);
  CHECK(head == first + 2, "head waits");

  // a fifth stall drops the vector arriving in that cycle
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 0);
  int64_t dropped = dm_bt_cycle(r.m) - 62;
  dm_bt_begin(r.m, 1, 1);
  CHECK(dm_bt_out_drops(r.m) == 1, "one drop");
  CHECK(dm_bt_occupancy(r.m) == 5, "still full");
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);

  // in order, the beat after the drop carries the gap bit
  int64_t expect = first + 3;
  int seen_gap = 0;
  for (int i = 0; i < 12; i++) {
    dm_bt_begin(r.m, 1, 1);
    if (dm_bt_port(r.m, &v, &status, NULL, NULL)) {
      CHECK(v == expect, "order: %lld expected %lld", (long long)v, (long long)expect);
      if (v == dropped + 1) {
        CHECK(status & DM_BT_BEAT_GAP, "gap after drop");
        seen_gap = 1;
      } else {
        CHECK(!(status & DM_BT_BEAT_GAP), "no gap on %lld", (long long)v);
      }
      expect = v + 1 + (v + 1 == dropped);
    }
    dm_bt_sample(r.m, NULL);
    dm_bt_end(r.m, 1);
  }
  CHECK(seen_gap, "gap seen");
  CHECK(dm_bt_occupancy(r.m) == 5, "a full FIFO stays full while writing");

  // IRQ_STATUS.OUT_DROP and OUT_DROPS by APB
  uint32_t value = rig_read(&r, NULL, DM_IRQ_STATUS, NULL);
  CHECK(value & DM_IRQ_OUT_DROP, "OUT_DROP set");
  value = rig_read(&r, NULL, DM_OUT_DROPS, NULL);
  CHECK(value == 1, "OUT_DROPS = 1");
  rig_write(&r, NULL, DM_OUT_CTRL, DM_OUT_CTRL_CLEAR);
  rig_idle(&r, NULL, 2);
  CHECK(dm_bt_out_drops(r.m) == 0, "drop clear");

  // OUT_EN cleared with the sink stalled: the FIFO drains with tvalid held
  r.tready = 0;
  rig_idle(&r, NULL, 2);
  rig_write(&r, NULL, DM_CTRL, DM_CTRL_LANE_EN);
  rig_idle(&r, NULL, 10);
  CHECK(dm_bt_occupancy(r.m) == 5, "full after stop %d", dm_bt_occupancy(r.m));
  r.tready = 1;
  rig_idle(&r, NULL, 5);
  CHECK(dm_bt_occupancy(r.m) == 0, "drained");

  // set again: writing restarts with a gap since the FIFO is empty
  rig_write(&r, NULL, DM_CTRL, DM_CTRL_LANE_EN | DM_CTRL_OUT_EN);
  int64_t restart = dm_bt_cycle(r.m) + 1;
  rig_idle(&r, NULL, 1);
  dm_bt_begin(r.m, 1, 1);
  CHECK(dm_bt_port(r.m, &v, &status, NULL, NULL) && v == restart - 62, "restart vector");
  CHECK(status & DM_BT_BEAT_GAP, "gap after restart");
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);

  // rst_n with the sink stalled: tvalid and OUT_ACTIVE low from its first cycle
  r.tready = 0;
  rig_idle(&r, NULL, 3);
  dm_bt_begin(r.m, 1, 1);
  CHECK(dm_bt_port(r.m, NULL, NULL, NULL, NULL) && dm_bt_out_active(r.m), "beat waits");
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 0);
  r.rst_n = 0;
  uint32_t word = 0;
  int err = 0;
  dm_bt_begin(r.m, 0, 1);
  CHECK(dm_bt_port(r.m, NULL, NULL, NULL, NULL) == 0, "tvalid low in the first rst_n cycle");
  CHECK(!dm_bt_out_active(r.m), "not writing in the first rst_n cycle");
  dm_bt_apb(r.m, 0, DM_STATUS, 0, 0, &word, NULL, &err, NULL);
  CHECK((word & (DM_STATUS_OUT_ACTIVE | DM_STATUS_LANE_RESET)) == DM_STATUS_LANE_RESET,
        "STATUS 0x%02x in the first rst_n cycle", word);
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);
  dm_bt_begin(r.m, 0, 1);
  CHECK(dm_bt_port(r.m, NULL, NULL, NULL, NULL) == 0, "tvalid low while rst_n");
  CHECK(dm_bt_occupancy(r.m) == 0, "FIFO emptied");
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 0);
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// Register file
// -----------------------------------------------------------------------------
static void test_regs(void) {
  rig_t r;
  int err;
  uint32_t prdata, mask;
  int known;
  rig_open(&r, 32);

  CHECK(rig_read(&r, NULL, DM_ID, &err) == DM_ID_VALUE && !err, "ID");
  CHECK(rig_read(&r, NULL, DM_LOS_TIME, &err) == DM_LOS_TIME_RESET, "LOS_TIME reset");
  CHECK(rig_read(&r, NULL, DM_SLICER_THR_LO, &err) == DM_SLICER_THR_LO_RESET, "THR_LO reset");
  CHECK(rig_read(&r, NULL, DM_SLICER_CFG, &err) == DM_SLICER_CFG_RESET, "SLICER_CFG reset");
  CHECK(rig_read(&r, NULL, DM_INGRESS_SLICE(31), &err) == DM_INGRESS_SLICE_RESET, "slice reset");
  CHECK(rig_read(&r, NULL, DM_SHADOW_COEF(0), &err) == 0x100, "tap 0 reset");
  CHECK(rig_read(&r, NULL, DM_PRESET_COEF(1), &err) == 0, "tap 1 reset");
  CHECK(rig_read(&r, NULL, DM_STATUS, &err) == (DM_STATUS_RESET), "STATUS reset");

  // unmapped, kept, read-only
  rig_read(&r, NULL, 0x01C, &err);
  CHECK(err, "gap address errs");
  CHECK(rig_read(&r, NULL, 0x800, &err) == 0 && err, "kept range errs");
  CHECK(rig_read(&r, NULL, 0xFFC, &err) == 0 && err, "top of map errs");
  CHECK(rig_write(&r, NULL, DM_STATUS, 0xFF), "RO write errs");
  CHECK(rig_read(&r, NULL, DM_UPDATE, &err) == 0 && !err, "WO reads 0");

  // strobes and sign extension
  rig_write(&r, NULL, DM_SLICER_THR_HI, 0x3FF);
  CHECK(rig_read(&r, NULL, DM_SLICER_THR_HI, &err) == 0xFFFFFFFFu, "sext");
  dm_bt_begin(r.m, 1, 1);
  dm_bt_apb(r.m, 1, DM_SLICER_CFG, 0x00AA0011u, 0x4, &prdata, &mask, &err, &known);
  dm_bt_end(r.m, 1);
  CHECK(rig_read(&r, NULL, DM_SLICER_CFG, &err) == 0x80AA0040u, "byte 2 only");
  dm_bt_begin(r.m, 1, 1);
  dm_bt_apb(r.m, 1, DM_CTRL, 0xFFFFFFFFu, 0x0, &prdata, &mask, &err, &known);
  dm_bt_end(r.m, 1);
  CHECK(!err && rig_read(&r, NULL, DM_CTRL, NULL) == 0, "no strobe, no change");
  rig_write(&r, NULL, DM_DP_CTRL, 0xFF);
  CHECK(rig_read(&r, NULL, DM_DP_CTRL, NULL) == DM_DP_CTRL_MASK, "DP_CTRL bits");
  rig_write(&r, NULL, DM_INGRESS_SLICE(2), 0xFFFFFFFFu);
  CHECK(rig_read(&r, NULL, DM_INGRESS_SLICE(2), NULL) == DM_INGRESS_SLICE_MASK, "slice bits");

  // adaptation ownership refuses host shadow access and commits
  rig_write(&r, NULL, DM_CTRL, DM_CTRL_COEF_OWNER);
  CHECK(rig_write(&r, NULL, DM_SHADOW_COEF(4), 7), "shadow write refused");
  CHECK(rig_read(&r, NULL, DM_SHADOW_COEF(4), NULL) == 0, "nothing changed");
  CHECK(rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_COMMIT | DM_COEF_CMD_PUBLISH), "commit refused");
  CHECK(!rig_write(&r, NULL, DM_STAGING_COEF(4), 9), "staging is free");
  CHECK(!rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_PUBLISH), "publish alone is fine");
  rig_idle(&r, NULL, 1);
  CHECK(rig_read(&r, NULL, DM_PRESET_COEF(4), NULL) == 9, "published");
  uint32_t irq = rig_read(&r, NULL, DM_IRQ_STATUS, NULL);
  CHECK(irq & DM_IRQ_COEF_REFUSE, "COEF_REFUSE set");
  rig_write(&r, NULL, DM_IRQ_STATUS, DM_IRQ_COEF_REFUSE);
  CHECK(!(rig_read(&r, NULL, DM_IRQ_STATUS, NULL) & DM_IRQ_COEF_REFUSE), "W1C");

  // a host commit takes effect at once, so an owner change right after it is
  // accepted; one that lost to the sequencer waits, and then the change is refused
  rig_write(&r, NULL, DM_CTRL, 0);
  rig_idle(&r, NULL, 12);
  rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_COMMIT);
  CHECK(!rig_write(&r, NULL, DM_CTRL, DM_CTRL_COEF_OWNER), "owner change after a commit");
  CHECK(!rig_write(&r, NULL, DM_CTRL, 0), "owner back");
  rig_idle(&r, NULL, 2);
  dm_bt_begin(r.m, 1, 1);
  dm_bt_apb(r.m, 1, DM_COEF_CMD, DM_COEF_CMD_COMMIT, 0xF, &prdata, &mask, &err, &known);
  dm_bt_coef_port(r.m, 0, 0, 0, 0, 0, 0, 1);
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);
  dm_bt_begin(r.m, 1, 1);
  dm_bt_apb(r.m, 1, DM_CTRL, DM_CTRL_COEF_OWNER, 0xF, &prdata, &mask, &err, &known);
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);
  CHECK(err, "owner change while the host commit waits is refused");
  CHECK(rig_read(&r, NULL, DM_CTRL, NULL) == 0, "nothing changed");
  CHECK(!rig_write(&r, NULL, DM_CTRL, DM_CTRL_COEF_OWNER), "owner change once it is taken");
  rig_write(&r, NULL, DM_CTRL, 0);

  // commit and publish while rst_n is low
  rig_write(&r, NULL, DM_CTRL, 0);
  r.rst_n = 0;
  CHECK(rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_PUBLISH), "publish in reset refused");
  r.rst_n = 1;

  // presetn: no transfer completes, registers return to reset
  dm_bt_begin(r.m, 1, 0);
  CHECK(dm_bt_apb(r.m, 0, DM_ID, 0, 0xF, &prdata, &mask, &err, &known) == 0, "pready low");
  dm_bt_end(r.m, 1);
  CHECK(rig_read(&r, NULL, DM_SLICER_THR_HI, NULL) == DM_SLICER_THR_HI_RESET, "reset by presetn");
  CHECK(rig_read(&r, NULL, DM_PRESET_COEF(4), NULL) == 0, "banks reset by presetn");
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// Commit priority on the bank ports
// -----------------------------------------------------------------------------
static void test_priority(void) {
  rig_t r;
  int16_t coef[32];
  rig_open(&r, 32);

  // staging 2, published; shadow 3; preset load and host commit in one cycle
  rig_write(&r, NULL, DM_STAGING_COEF(0), 2);
  rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_PUBLISH);
  rig_write(&r, NULL, DM_SHADOW_COEF(0), 3);
  rig_write(&r, NULL, DM_STAGING_COEF(0), 5);
  dm_bt_begin(r.m, 1, 1);
  uint32_t prdata, mask;
  int err, known;
  dm_bt_apb(r.m, 1, DM_COEF_CMD, DM_COEF_CMD_COMMIT | DM_COEF_CMD_PUBLISH, 0xF, &prdata, &mask, &err, &known);
  dm_bt_coef_port(r.m, 0, 0, 0, 0, 0, 1, 0);
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);
  dm_bt_bank(r.m, 0, coef);
  CHECK(coef[0] == 2, "preset load reads the preset before the publish, got %d", coef[0]);
  CHECK(dm_bt_last_source(r.m) == DM_BT_SRC_SEQ_PRESET, "source preset");
  dm_bt_bank(r.m, 3, coef);
  CHECK(coef[0] == 5, "publish acts at the same boundary");
  rig_idle(&r, NULL, 3);
  dm_bt_bank(r.m, 0, coef);
  CHECK(coef[0] == 2 && dm_bt_commit_count(r.m) == 1, "host commit cancelled");

  // sequencer shadow commit against host: host waits one vector
  rig_write(&r, NULL, DM_SHADOW_COEF(0), 7);
  dm_bt_begin(r.m, 1, 1);
  dm_bt_apb(r.m, 1, DM_COEF_CMD, DM_COEF_CMD_COMMIT, 0xF, &prdata, &mask, &err, &known);
  dm_bt_coef_port(r.m, 0, 0, 0, 0, 0, 0, 1);
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);
  CHECK(dm_bt_last_source(r.m) == DM_BT_SRC_SEQ_SHADOW, "sequencer first");
  dm_bt_begin(r.m, 1, 1);
  CHECK(dm_bt_pending(r.m), "host pending");
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);
  CHECK(dm_bt_last_source(r.m) == DM_BT_SRC_HOST && dm_bt_commit_count(r.m) == 3, "host next");

  // adaptation port under host ownership is ignored
  dm_bt_begin(r.m, 1, 1);
  dm_bt_coef_port(r.m, 1, 0, 11, 1, 1, 0, 0);
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);
  dm_bt_bank(r.m, 1, coef);
  CHECK(coef[0] == 7 && dm_bt_commit_count(r.m) == 3, "ignored");
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// presetn on the register outputs
// -----------------------------------------------------------------------------
static void test_presetn(void) {
  rig_t r;
  int known = 0;
  uint32_t word = 0, mask = 0;
  int err = 0;
  rig_open(&r, 32);

  // PI_MANUAL 42, a trim, and COEF_REFUSE enabled and set by a refused publish
  rig_write(&r, NULL, DM_PI_MANUAL, 42);
  rig_write(&r, NULL, DM_SKEW_TRIM(3), 0x25);
  rig_write(&r, NULL, DM_IRQ_ENABLE, DM_IRQ_COEF_REFUSE);
  r.rst_n = 0;
  CHECK(rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_PUBLISH), "publish refused in rst_n");
  r.rst_n = 1;
  rig_idle(&r, NULL, 3);
  dm_bt_begin(r.m, 1, 1);
  CHECK(dm_bt_pi_code(r.m) == 42 && dm_bt_skew_trim(r.m, 3) == -27, "outputs follow");
  CHECK(dm_bt_irq(r.m, &known) == 1, "irq high");
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);

  // first cycle of presetn: outputs still hold, every one is 0 from the next
  dm_bt_begin(r.m, 1, 0);
  CHECK(dm_bt_pi_code(r.m) == 42 && dm_bt_irq(r.m, NULL) == 1, "held in the first cycle");
  CHECK(dm_bt_apb(r.m, 0, DM_ID, 0, 0xF, &word, &mask, &err, &known) == 0, "pready low");
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);
  dm_bt_begin(r.m, 1, 0);
  CHECK(dm_bt_pi_code(r.m) == 0, "pi_code reset, got %d", dm_bt_pi_code(r.m));
  CHECK(dm_bt_skew_trim(r.m, 3) == 0, "skew_trim reset");
  CHECK(dm_bt_irq(r.m, &known) == 0, "irq reset");
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);
  r.presetn = 1;
  rig_idle(&r, NULL, 2);
  CHECK(dm_bt_pi_code(r.m) == 0 && dm_bt_irq(r.m, NULL) == 0, "stays reset");

  // a write landing after presetn still drives pi_code two cycles later
  rig_write(&r, NULL, DM_PI_MANUAL, 9);
  dm_bt_begin(r.m, 1, 1);
  CHECK(dm_bt_pi_code(r.m) == 0, "not yet");
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);
  dm_bt_begin(r.m, 1, 1);
  CHECK(dm_bt_pi_code(r.m) == 9, "t + 2");

  // a write with no strobe to a read-only register completes without error
  dm_bt_apb(r.m, 1, DM_STATUS, 0xFF, 0, &word, &mask, &err, &known);
  CHECK(!err && known, "no strobe, no error");
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// Preset list and bank hold
// -----------------------------------------------------------------------------
static void bank_cycle(rig_t *r, uint32_t addr, uint32_t wdata, int commit, int seq_preset,
                       int seq_index, int hold) {
  uint32_t prdata, mask;
  int err, known;
  dm_bt_begin(r->m, 1, 1);
  if (addr) dm_bt_apb(r->m, 1, addr, wdata, 0xF, &prdata, &mask, &err, &known);
  if (commit) dm_bt_host_port(r->m, 0, 0, 0, 0, 1, 0, 0, 0);
  dm_bt_coef_port(r->m, 0, 0, 0, 0, 0, seq_preset, 0);
  dm_bt_seq_port(r->m, seq_index, hold);
  dm_bt_sample(r->m, NULL);
  dm_bt_end(r->m, 1);
}

static void test_preset_list(void) {
  rig_t r;
  int16_t coef[32];
  rig_open(&r, 32);

  // reset values, read back through PRESET_SEL from the next access on
  int ok = 1;
  for (int i = 0; i < DM_BT_PRESETS; i++) {
    rig_write(&r, NULL, DM_PRESET_SEL, (uint32_t)i);
    ok &= rig_read(&r, NULL, DM_PRESET_CURSOR, NULL) == (uint32_t)dm_preset_reset[i][32];
    for (int k = 0; k < 32; k++)
      ok &= rig_read(&r, NULL, DM_PRESET_COEF(k), NULL) == (uint32_t)dm_preset_reset[i][k];
  }
  CHECK(ok, "preset reset values");
  rig_write(&r, NULL, DM_PRESET_SEL, 0xFFFFFFFFu);
  CHECK(rig_read(&r, NULL, DM_PRESET_SEL, NULL) == DM_PRESET_SEL_MASK, "PRESET_SEL bits");

  // publish the staging set, identity with tap 5 at 77, to preset 2 only
  rig_write(&r, NULL, DM_STAGING_COEF(5), 77);
  rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_PUBLISH | 2u << DM_COEF_CMD_INDEX_LSB);
  ok = 1;
  for (int i = 0; i < DM_BT_PRESETS; i++) {
    dm_bt_bank(r.m, DM_BT_BANK_PRESET(i), coef);
    ok &= coef[5] == (i == 2 ? 77 : dm_preset_reset[i][5]);
  }
  CHECK(ok, "publish to COEF_CMD.INDEX 2");
  rig_write(&r, NULL, DM_PRESET_SEL, 2);
  CHECK(rig_read(&r, NULL, DM_PRESET_COEF(5), NULL) == 77, "preset 2 read back");
  rig_write(&r, NULL, DM_PRESET_SEL, 1);
  CHECK(rig_read(&r, NULL, DM_PRESET_COEF(5), NULL) == (uint32_t)dm_preset_reset[1][5],
        "preset 1 read back");

  // a load of preset 2 meets a publish to it and reads it from before
  rig_write(&r, NULL, DM_STAGING_COEF(5), 99);
  bank_cycle(&r, DM_COEF_CMD, DM_COEF_CMD_PUBLISH | 2u << DM_COEF_CMD_INDEX_LSB, 0, 1, 2, 1);
  int cursor = dm_bt_bank(r.m, 0, coef);
  CHECK(coef[0] == 256 && coef[5] == 77 && cursor == 0 &&
        dm_bt_last_source(r.m) == DM_BT_SRC_SEQ_PRESET, "load of preset 2");
  dm_bt_bank(r.m, DM_BT_BANK_PRESET(2), coef);
  CHECK(coef[5] == 99, "publish in the cycle of the load");

  // a host commit strobe is dropped while the hold flag is 1
  rig_write(&r, NULL, DM_SHADOW_COEF(5), 55);
  int commits = dm_bt_commit_count(r.m);
  bank_cycle(&r, 0, 0, 1, 0, 0, 1);
  rig_idle(&r, NULL, 2);
  dm_bt_bank(r.m, 0, coef);
  CHECK(coef[5] == 77 && dm_bt_commit_count(r.m) == commits, "host strobe dropped in hold");
  bank_cycle(&r, 0, 0, 1, 0, 0, 0);
  dm_bt_bank(r.m, 0, coef);
  CHECK(coef[5] == 55 && dm_bt_commit_count(r.m) == commits + 1, "host commit outside hold");
  dm_bt_free(r.m);

  // Wait for signal holds the bank. A commit is refused with the publish of
  // its write, under either ownership, and a publish alone is taken.
  rig_open(&r, 32);
  rig_write(&r, NULL, DM_SEQ_CTRL, DM_SEQ_CTRL_AUTO);
  rig_write(&r, NULL, DM_CTRL, DM_CTRL_LANE_EN);
  rig_idle(&r, NULL, 2);
  CHECK(dm_bt_seq_state(r.m) == DM_STATE_WAIT_SIGNAL && dm_bt_seq_hold(r.m), "wait holds");
  CHECK(rig_read(&r, NULL, DM_STATUS, NULL) & DM_STATUS_SEQ_BANK, "STATUS.SEQ_BANK");
  rig_write(&r, NULL, DM_STAGING_COEF(3), 12);
  CHECK(rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_COMMIT | DM_COEF_CMD_PUBLISH |
                                            1u << DM_COEF_CMD_INDEX_LSB),
        "commit refused in hold");
  dm_bt_bank(r.m, DM_BT_BANK_PRESET(1), coef);
  CHECK(coef[3] == dm_preset_reset[1][3], "publish of the refused write not made");
  CHECK(rig_read(&r, NULL, DM_IRQ_STATUS, NULL) & DM_IRQ_COEF_REFUSE, "COEF_REFUSE");
  rig_write(&r, NULL, DM_CTRL, DM_CTRL_LANE_EN | DM_CTRL_COEF_OWNER);
  CHECK(rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_COMMIT), "refused under adaptation ownership");
  CHECK(!rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_PUBLISH | 1u << DM_COEF_CMD_INDEX_LSB),
        "publish alone taken in hold");
  dm_bt_bank(r.m, DM_BT_BANK_PRESET(1), coef);
  CHECK(coef[3] == 12, "published to preset 1");
  rig_write(&r, NULL, DM_CTRL, DM_CTRL_LANE_EN);
  rig_write(&r, NULL, DM_SEQ_CTRL, 0);
  rig_idle(&r, NULL, 2);
  CHECK(!dm_bt_seq_hold(r.m) && !(rig_read(&r, NULL, DM_STATUS, NULL) & DM_STATUS_SEQ_BANK),
        "no hold while disabled");
  CHECK(!rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_COMMIT), "commit taken while disabled");
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// MLSE kernels
// -----------------------------------------------------------------------------
static int level_value(int symbol) { return 2 * symbol - 3; }

// Rounded table of an INIT with scale 64, as the lane would hold it
static void init_table(int alpha, int16_t table[16]) {
  for (int i = 0; i < 16; i++)
    table[i] = (int16_t)dm_bt_level_round(dm_bt_level_init_entry(64, alpha, i));
}

static uint32_t rng_state = 12345;

static uint32_t rng(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
}

// y of symbols s[0..n-1] with s[-1] in front, on the table levels
static void noiseless(const uint8_t *s, int first_prev, int n, const int16_t table[16],
                      int16_t *y) {
  for (int j = 0; j < n; j++) {
    int prev = j ? s[j - 1] : first_prev;
    y[j] = table[4 * s[j] + prev];
  }
}

static void test_mlse_kernels(void) {
  int16_t table[16], y[64];
  uint8_t s[64], sym[32], rel[32];
  int merge;

  // branch metric saturations
  CHECK(dm_bt_mlse_bm(10, 0, 0) == 100, "bm plain");
  CHECK(dm_bt_mlse_bm(0, 127, 0) == 2047, "bm 127 squared clips at 2047");
  CHECK(dm_bt_mlse_bm(0, 300, 3) == 16129 >> 3, "distance clips at 127");
  CHECK(dm_bt_mlse_bm(-512, 511, 7) == 126, "full distance with shift 7");
  CHECK(dm_bt_mlse_bm(5, 2, 2) == 2, "9 >> 2");

  // table values of the reset table and of alpha 64
  init_table(0, table);
  CHECK(table[0] == -192 && table[5] == -64 && table[10] == 64 && table[15] == 192, "reset table");
  init_table(64, table);
  CHECK(table[4 * 3 + 0] == 192 - 48 && table[4 * 1 + 2] == -64 + 16, "alpha 64 table");

  // noiseless symbols come back with every flag set
  for (int alpha = 0; alpha <= 128; alpha += 64) {
    init_table(alpha, table);
    for (int trial = 0; trial < 20; trial++) {
      int first = rng() & 3;
      for (int j = 0; j < 64; j++) s[j] = rng() & 3;
      noiseless(s, first, 64, table, y);
      dm_bt_mlse_block(y, table, 2, 64, sym, rel, &merge);
      int bad = 0;
      for (int i = 0; i < 32; i++) bad |= sym[i] != s[16 + i] || !rel[i];
      CHECK(!bad, "noiseless block, alpha %d", alpha);
      CHECK(!merge, "noiseless block merges");
      CHECK(!dm_bt_mlse_deficit(y, table, 2), "noiseless block is no deficit event");
    }
  }

  // y half way between levels 1 and 2 ties every step; the tree keeps 1
  init_table(0, table);
  for (int j = 0; j < 64; j++) y[j] = 0;
  dm_bt_mlse_block(y, table, 2, 1, sym, rel, &merge);
  int ones = 0, flags = 0;
  for (int i = 0; i < 32; i++) {
    ones += sym[i] == 1;
    flags += rel[i];
  }
  CHECK(ones == 32 && flags == 0, "tie of 1 and 2 decides 1, low margin (%d, %d)", ones, flags);
  dm_bt_mlse_block(y, table, 2, 0, sym, rel, &merge);
  flags = 0;
  for (int i = 0; i < 32; i++) flags += rel[i];
  CHECK(flags == 32, "margin 0 marks every symbol reliable");

  // half way between 2 and 3 decides 2
  for (int j = 0; j < 64; j++) y[j] = 128;
  dm_bt_mlse_block(y, table, 2, 0, sym, rel, &merge);
  int twos = 0;
  for (int i = 0; i < 32; i++) twos += sym[i] == 2;
  CHECK(twos == 32, "tie of 2 and 3 decides 2");

  // Noiseless, reset table, shift 4: a wrong state costs (127 * 127) >> 4 =
  // 1008 in the step before, so every loser is exactly 1008 above the winner.
  for (int j = 0; j < 64; j++) s[j] = rng() & 3;
  noiseless(s, 0, 64, table, y);
  dm_bt_mlse_block(y, table, 4, 1008, sym, rel, &merge);
  flags = 0;
  for (int i = 0; i < 32; i++) flags += rel[i];
  CHECK(flags == 32, "margin equal to the distance is reliable");
  dm_bt_mlse_block(y, table, 4, 1009, sym, rel, &merge);
  flags = 0;
  for (int i = 0; i < 32; i++) flags += rel[i];
  CHECK(flags == 0, "margin one above the distance is not");

  // With alpha 256 the levels depend on a + a' only, so 0303.. 3030.. 1212..
  // and 2121.. all give y = 0 with zero metric and never merge
  init_table(256, table);
  for (int j = 0; j < 64; j++) y[j] = 0;
  dm_bt_mlse_block(y, table, 2, 0, sym, rel, &merge);
  CHECK(merge, "four equal paths do not merge");
  CHECK(dm_bt_mlse_deficit(y, table, 2), "merge failure is a deficit event");
}

// Modulo metrics against exact ones, on a chain that wraps many times
static void test_mlse_modulo(void) {
  int16_t table[16];
  init_table(128, table);
  table[3] = -512;
  table[12] = 511;
  int pm[4] = {0, 0, 0, 0};
  int64_t exact[4] = {0, 0, 0, 0};
  int bad = 0, wraps = 0;
  for (int k = 0; k < 200000; k++) {
    int y = (int)(rng() % 1024) - 512;
    int next[4];
    int64_t next_exact[4];
    for (int a = 0; a < 4; a++) {
      int c[4];
      int64_t ce[4];
      for (int p = 0; p < 4; p++) {
        int bm = dm_bt_mlse_bm(y, table[4 * a + p], 0);
        c[p] = (pm[p] + bm) & 8191;
        ce[p] = exact[p] + bm;
      }
      // x <= y when (x - y) mod 8192 read as signed 13 bits is at most 0
#define LE(x, y) (((((x) - (y)) & 8191) ^ 4096) - 4096 <= 0)
      int w01 = LE(c[0], c[1]) ? 0 : 1;
      int w23 = LE(c[2], c[3]) ? 2 : 3;
      int win = LE(c[w01], c[w23]) ? w01 : w23;
#undef LE
      int e01 = ce[0] <= ce[1] ? 0 : 1;
      int e23 = ce[2] <= ce[3] ? 2 : 3;
      int ewin = ce[e01] <= ce[e23] ? e01 : e23;
      bad |= win != ewin;
      next[a] = c[win];
      next_exact[a] = ce[ewin];
    }
    for (int a = 0; a < 4; a++) {
      pm[a] = next[a];
      exact[a] = next_exact[a];
      bad |= (exact[a] & 8191) != pm[a];
    }
    if (pm[0] < 2048 && exact[0] > 8192) wraps++;
  }
  CHECK(!bad, "modulo decisions and metrics equal the exact ones");
  CHECK(wraps > 100, "metrics wrapped (%d)", wraps);
}

// Block kernel against the full-length run
static void test_mlse_random(void) {
  int16_t table[16];
  uint8_t sym[32], rel[32], full[64];
  int merge;

  // a 64-symbol run is the block itself, so the decided part must agree
  for (int trial = 0; trial < 2000; trial++) {
    int16_t y[64];
    init_table((int)(rng() % 256), table);
    int shift = (int)(rng() % 8);
    for (int j = 0; j < 64; j++) y[j] = (int16_t)((int)(rng() % 1024) - 512);
    dm_bt_mlse_block(y, table, shift, 0, sym, rel, &merge);
    dm_bt_viterbi(y, 64, table, shift, full);
    CHECK(!memcmp(sym, &full[16], 32), "64-step run equals the block, trial %d", trial);
  }

  // long noisy runs: every block that is no deficit event agrees
  int n = 32 * 400 + 64;
  int16_t *y = malloc(sizeof(int16_t) * (size_t)n);
  uint8_t *s = malloc((size_t)n);
  uint8_t *all = malloc((size_t)n);
  int blocks = 0, deficits = 0, merges = 0, mismatched = 0, differ = 0;
  for (int run = 0; run < 8; run++) {
    int alpha = 80 * (run % 4);
    int noise = 30 + 30 * run;
    init_table(alpha, table);
    for (int j = 0; j < n; j++) s[j] = rng() & 3;
    noiseless(s, 0, n, table, y);
    for (int j = 0; j < n; j++) {
      int value = y[j] + (int)(rng() % (2 * noise + 1)) - noise;
      y[j] = (int16_t)(value > 511 ? 511 : value < -512 ? -512 : value);
    }
    dm_bt_viterbi(y, n, table, 2, all);
    for (int start = 16; start + 48 <= n; start += 32) {
      dm_bt_mlse_block(&y[start - 16], table, 2, 0, sym, rel, &merge);
      int deficit = dm_bt_mlse_deficit(&y[start - 16], table, 2);
      blocks++;
      merges += merge;
      deficits += deficit;
      if (memcmp(sym, &all[start], 32)) {
        differ++;
        if (!deficit) mismatched++;
      }
    }
  }
  CHECK(mismatched == 0, "%d of %d blocks differ without a deficit event", mismatched, blocks);
  CHECK(deficits < blocks, "deficit events %d of %d", deficits, blocks);
  printf("random blocks %d, deficit events %d, merge failures %d, differing %d\n", blocks,
         deficits, merges, differ);
  free(y);
  free(s);
  free(all);
}

// -----------------------------------------------------------------------------
// Level estimator arithmetic
// -----------------------------------------------------------------------------
static void test_level_arithmetic(void) {
  for (int i = 0; i < 16; i++)
    CHECK(dm_bt_level_init_entry(64, 0, i) == 4096 * level_value(i >> 2), "reset entry %d", i);
  CHECK(dm_bt_level_init_entry(100, 128, 12) == 9600, "(100 * (768 - 384) + 2) >> 2");
  CHECK(dm_bt_level_init_entry(3, 1, 5) == -193, "(3 * (-256 - 1) + 2) >> 2 rounds down");
  CHECK(dm_bt_level_init_entry(511, 255, 15) == 32767, "INIT saturates high");
  CHECK(dm_bt_level_init_entry(511, 255, 0) == -32768, "INIT saturates low");

  CHECK(dm_bt_level_round(-32) == 0, "-32 rounds up to 0");
  CHECK(dm_bt_level_round(-33) == -1, "-33 rounds to -1");
  CHECK(dm_bt_level_round(32767) == 511, "T saturates high");
  CHECK(dm_bt_level_round(-32768) == -512, "T low end");

  CHECK(dm_bt_level_learn(100, 2, 2) == 104, "up by 4");
  CHECK(dm_bt_level_learn(100, 1, 0) == 99, "down by 1");
  CHECK(dm_bt_level_learn(128, 2, 5) == 128, "equal holds");
  CHECK(dm_bt_level_learn(32700, 511, 7) == 32767, "update saturates high");
  CHECK(dm_bt_level_learn(-32700, -512, 7) == -32768, "update saturates low");
}

// -----------------------------------------------------------------------------
// Level estimator in the lane
// -----------------------------------------------------------------------------
static void apb_strobed(rig_t *r, uint32_t addr, uint32_t wdata, uint32_t strb, int *err) {
  uint32_t prdata, mask;
  int known;
  dm_bt_begin(r->m, r->rst_n, r->presetn);
  dm_bt_apb(r->m, 1, addr, wdata, strb, &prdata, &mask, err, &known);
  dm_bt_sample(r->m, NULL);
  dm_bt_end(r->m, 1);
}

static void test_level_host(void) {
  rig_t r;
  int err;
  rig_open(&r, 32);

  // INIT loads at the edge ending the cycle after the command
  rig_write(&r, NULL, DM_LEVEL_INIT, 100 | 128u << DM_LEVEL_INIT_ALPHA_LSB);
  rig_write(&r, NULL, DM_LEVEL_CMD, DM_LEVEL_CMD_INIT);
  CHECK(dm_bt_level_entry(r.m, 12) == 12288, "INIT not loaded at its own edge");
  rig_idle(&r, NULL, 1);
  CHECK(dm_bt_level_entry(r.m, 12) == 9600, "INIT loaded one edge later");
  CHECK(rig_read(&r, NULL, DM_LEVEL_TABLE(0), &err) == (uint32_t)-28800 && !err,
        "entry 0 reads sign-extended");

  // host writes land at the edge ending their cycle, bytes 0 and 1 only
  rig_write(&r, NULL, DM_LEVEL_TABLE(3), 0x1234);
  CHECK(dm_bt_level_entry(r.m, 3) == 0x1234, "host write");
  apb_strobed(&r, DM_LEVEL_TABLE(3), 0xFFFFFF56u, 0x1, &err);
  CHECK(dm_bt_level_entry(r.m, 3) == 0x1256, "byte 0 only");
  apb_strobed(&r, DM_LEVEL_TABLE(3), 0x0000AB00u, 0x2, &err);
  CHECK(rig_read(&r, NULL, DM_LEVEL_TABLE(3), NULL) == 0xFFFFAB56u, "byte 1, sign-extended");
  apb_strobed(&r, DM_LEVEL_TABLE(3), 0x7F7F7F7Fu, 0xC, &err);
  CHECK(!err && dm_bt_level_entry(r.m, 3) == (int16_t)0xAB56, "bytes 2 and 3 change nothing");

  // a host write at the INIT edge wins for its entry only
  rig_write(&r, NULL, DM_LEVEL_CMD, DM_LEVEL_CMD_INIT);
  rig_write(&r, NULL, DM_LEVEL_TABLE(5), 777);
  CHECK(dm_bt_level_entry(r.m, 5) == 777, "host write beats INIT");
  CHECK(dm_bt_level_entry(r.m, 6) == -3200, "INIT elsewhere");
  CHECK(dm_bt_level_entry(r.m, 3) == dm_bt_level_init_entry(100, 128, 3), "INIT over the earlier write");

  // accepted while rst_n is low, kept through it
  r.rst_n = 0;
  CHECK(!rig_write(&r, NULL, DM_LEVEL_TABLE(7), 4321), "table write in rst_n");
  CHECK(!rig_write(&r, NULL, DM_LEVEL_CMD, DM_LEVEL_CMD_INIT), "INIT in rst_n");
  rig_idle(&r, NULL, 2);
  r.rst_n = 1;
  CHECK(dm_bt_level_entry(r.m, 7) == dm_bt_level_init_entry(100, 128, 7), "INIT in rst_n loads");

  // presetn restores the reset table
  r.presetn = 0;
  rig_idle(&r, NULL, 1);
  r.presetn = 1;
  for (int i = 0; i < 16; i++)
    CHECK(dm_bt_level_entry(r.m, i) == 4096 * level_value(i >> 2), "presetn entry %d", i);
  dm_bt_free(r.m);
}

// Symbol p & 3 at position p, every update positive with STEP 0
static const int8_t learn_sample[4] = {-44, -12, 20, 52};

static void test_level_learning(void) {
  rig_t r;
  int lanes = 32;
  int8_t s[DM_BT_LANES_MAX];
  uint8_t sym[DM_BT_LANES_MAX];
  int expected[16];
  int pending = -1, position = 1, updates = 0;
  const int64_t thaw = 40, freeze = 150;
  rig_open(&r, lanes);
  for (int p = 0; p < lanes; p++) s[p] = learn_sample[p & 3];
  for (int i = 0; i < 16; i++) expected[i] = 4096 * level_value(i >> 2);

  for (int64_t c = 0; c < 220; c++) {
    uint32_t prdata, mask;
    int err, known, mismatch = 0;
    int64_t v;
    dm_bt_begin(r.m, 1, 1);
    if (c == thaw || c == freeze)
      dm_bt_apb(r.m, 1, DM_LEVEL_CTRL, c == thaw ? 0 : DM_LEVEL_CTRL_FREEZE, 0xF, &prdata, &mask,
                &err, &known);
    dm_bt_sample(r.m, s);
    for (int i = 0; i < 16; i++) mismatch |= dm_bt_level_entry(r.m, i) != expected[i];
    CHECK(!mismatch, "entries in cycle %lld", (long long)c);
    int late = dm_bt_late_tap(r.m, &v, NULL, sym, NULL, NULL);
    dm_bt_end(r.m, 1);

    // the update staged in cycle c - 1 lands at the edge ending c
    if (pending >= 0) {
      expected[pending]++;
      updates++;
    }
    pending = -1;
    if (late) {
      CHECK(sym[position] == (position & 3), "late tap symbol");
      if (c > thaw && c <= freeze) pending = 4 * sym[position] + sym[position - 1];
      position = position + 1 < lanes ? position + 1 : 1;
    }
  }
  CHECK(updates == (int)(freeze - 59), "updates while thawed (%d)", updates);
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// MLSE in the lane
// -----------------------------------------------------------------------------
static const int8_t mlse_sample[4] = {-48, -16, 16, 48};

static void test_mlse_lane(void) {
  rig_t r;
  int lanes = 64;
  static uint8_t sent[256][DM_BT_LANES_MAX];
  int8_t s[DM_BT_LANES_MAX];
  uint8_t sym[DM_BT_LANES_MAX], rel[DM_BT_LANES_MAX];
  const int64_t enable = 20, path_write = 28, apply = 30, status_read = 35, clear = 150;
  const int64_t disable = 170, cycles = 260;
  int64_t first_decided = enable - 7, last_decided = disable - 10, first_path = apply + 2;
  rig_open(&r, lanes);

  for (int64_t c = 0; c < cycles; c++) {
    uint32_t prdata = 0, mask, addr = 0, wdata = 0;
    int err, known, write = 1, mlse;
    int64_t v;
    for (int p = 0; p < lanes; p++) {
      sent[c & 255][p] = rng() & 3;
      s[p] = mlse_sample[sent[c & 255][p]];
    }
    if (c == enable) addr = DM_MLSE_CTRL, wdata = DM_MLSE_CTRL_ENABLE;
    if (c == path_write) addr = DM_DP_CTRL, wdata = DM_DP_CTRL_PATH_MLSE;
    if (c == apply) addr = DM_UPDATE, wdata = DM_UPDATE_APPLY;
    if (c == status_read) addr = DM_STATUS, write = 0;
    if (c == clear) addr = DM_MLSE_CMD, wdata = DM_MLSE_CMD_CLEAR;
    if (c == disable) addr = DM_MLSE_CTRL, wdata = 0;

    dm_bt_begin(r.m, 1, 1);
    if (addr) dm_bt_apb(r.m, write, addr, wdata, 0xF, &prdata, &mask, &err, &known);
    if (c == status_read) CHECK(prdata & DM_STATUS_PATH_MLSE, "STATUS.PATH_MLSE after APPLY");
    dm_bt_sample(r.m, s);

    // mlse_out carries vector c - 59
    int valid = dm_bt_mlse_out(r.m, &v, sym, rel);
    v = c - DM_BT_AT_MLSE_OUT;
    int decided = v >= first_decided && v <= last_decided;
    CHECK(valid == decided, "mlse_out valid %d for vector %lld", valid, (long long)v);
    if (valid) {
      int bad = 0;
      for (int p = 0; p < lanes; p++) bad |= sym[p] != sent[v & 255][p] || !rel[p];
      CHECK(!bad, "noiseless MLSE decisions of vector %lld", (long long)v);
    }

    // late tap carries vector c - 60 and takes the MLSE where it decided
    if (dm_bt_late_tap(r.m, &v, NULL, sym, rel, &mlse)) {
      int want = v >= first_path && v >= first_decided && v <= last_decided;
      CHECK(mlse == want, "path bit %d of vector %lld", mlse, (long long)v);
      int bad = 0;
      for (int p = 0; p < lanes; p++) bad |= sym[p] != sent[v & 255][p];
      CHECK(!bad, "late tap symbols of vector %lld", (long long)v);
    }

    // counters include vector v from cycle v + 60, the clear acts at its edge
    int64_t from = c > clear ? clear + 1 - 59 : first_decided;
    int64_t to = c - 60 < last_decided ? c - 60 : last_decided;
    uint32_t count = to >= from ? (uint32_t)(to - from + 1) : 0;
    CHECK(dm_bt_mlse_vectors(r.m) == count, "MLSE_VECTORS %u, expected %u in cycle %lld",
          dm_bt_mlse_vectors(r.m), count, (long long)c);
    CHECK(dm_bt_mlse_merges(r.m) == 0, "no merge events");
    dm_bt_end(r.m, 1);
  }
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// MLSE and level registers
// -----------------------------------------------------------------------------
// MLSE_CTRL.STATES, bits 11:8, reads the build's MLSE_STATES
#define MLSE_CTRL_STATES_4  0x00000400u
#define MLSE_CTRL_STATES_8  0x00000800u

static void test_regs_mlse(void) {
  rig_t r;
  int err;
  rig_open(&r, 32);

  CHECK(rig_read(&r, NULL, DM_MLSE_CTRL, &err) == MLSE_CTRL_STATES_4 && !err, "MLSE_CTRL reset");
  CHECK(rig_read(&r, NULL, DM_MLSE_CFG, &err) == 0x00030040u && !err, "MLSE_CFG reset");
  CHECK(rig_read(&r, NULL, DM_MLSE_MERGES, &err) == 0 && !err, "MLSE_MERGES reset");
  CHECK(rig_read(&r, NULL, DM_MLSE_VECTORS, &err) == 0 && !err, "MLSE_VECTORS reset");
  CHECK(rig_read(&r, NULL, DM_MLSE_CMD, &err) == 0 && !err, "MLSE_CMD reads 0");
  CHECK(rig_read(&r, NULL, DM_LEVEL_CTRL, &err) == 0x51 && !err, "LEVEL_CTRL reset");
  CHECK(rig_read(&r, NULL, DM_LEVEL_INIT, &err) == 0x40 && !err, "LEVEL_INIT reset");
  CHECK(rig_read(&r, NULL, DM_LEVEL_CMD, &err) == 0 && !err, "LEVEL_CMD reads 0");
  static const uint32_t table_reset[4] = {0xFFFFD000u, 0xFFFFF000u, 0x1000u, 0x3000u};
  for (int i = 0; i < 16; i++)
    CHECK(rig_read(&r, NULL, DM_LEVEL_TABLE(i), &err) == table_reset[i >> 2] && !err,
          "LEVEL_TABLE[%d] reset", i);

  // holes of the range and its neighbours
  static const uint32_t holes[] = {0x6FC, 0x714, 0x718, 0x73C, 0x74C, 0x77C, 0x7C0, 0x7FC, 0x800};
  for (unsigned i = 0; i < sizeof(holes) / sizeof(holes[0]); i++) {
    CHECK(rig_read(&r, NULL, holes[i], &err) == 0 && err, "read 0x%03x errs", holes[i]);
    CHECK(rig_write(&r, NULL, holes[i], 0xFFFFFFFFu), "write 0x%03x errs", holes[i]);
  }
  CHECK(rig_write(&r, NULL, DM_MLSE_MERGES, 1), "MLSE_MERGES is read-only");
  CHECK(rig_write(&r, NULL, DM_MLSE_VECTORS, 1), "MLSE_VECTORS is read-only");

  // field masks
  rig_write(&r, NULL, DM_MLSE_CFG, 0xFFFFFFFFu);
  CHECK(rig_read(&r, NULL, DM_MLSE_CFG, NULL) == DM_MLSE_CFG_MASK, "MLSE_CFG bits");
  rig_write(&r, NULL, DM_LEVEL_CTRL, 0xFFFFFFFFu);
  CHECK(rig_read(&r, NULL, DM_LEVEL_CTRL, NULL) == DM_LEVEL_CTRL_MASK, "LEVEL_CTRL bits");
  rig_write(&r, NULL, DM_LEVEL_INIT, 0xFFFFFFFFu);
  CHECK(rig_read(&r, NULL, DM_LEVEL_INIT, NULL) == DM_LEVEL_INIT_MASK, "LEVEL_INIT bits");
  rig_write(&r, NULL, DM_MLSE_CTRL, 0xFFFFFFFFu);
  CHECK(rig_read(&r, NULL, DM_MLSE_CTRL, NULL) == (MLSE_CTRL_STATES_4 | DM_MLSE_CTRL_ENABLE),
        "MLSE_CTRL bits");

  // everything accepted while rst_n is low
  r.rst_n = 0;
  CHECK(!rig_write(&r, NULL, DM_MLSE_CFG, 0x30010), "MLSE_CFG in rst_n");
  CHECK(!rig_write(&r, NULL, DM_UPDATE, DM_UPDATE_APPLY), "APPLY in rst_n");
  CHECK(!rig_write(&r, NULL, DM_MLSE_CMD, DM_MLSE_CMD_CLEAR), "CLEAR in rst_n");
  CHECK(!rig_write(&r, NULL, DM_LEVEL_CTRL, 0x31), "LEVEL_CTRL in rst_n");
  r.rst_n = 1;
  CHECK(rig_read(&r, NULL, DM_MLSE_CFG, NULL) == 0x30010, "MLSE_CFG kept");

  // presetn restores the defaults
  r.presetn = 0;
  rig_idle(&r, NULL, 1);
  r.presetn = 1;
  CHECK(rig_read(&r, NULL, DM_MLSE_CFG, NULL) == DM_MLSE_CFG_RESET, "MLSE_CFG after presetn");
  CHECK(rig_read(&r, NULL, DM_MLSE_CTRL, NULL) == MLSE_CTRL_STATES_4, "MLSE_CTRL after presetn");
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// Loop arithmetic
// -----------------------------------------------------------------------------
static void test_loop_arithmetic(void) {
  // rounding, ties toward plus infinity
  CHECK(dm_bt_round_shift(5, 1) == 3, "2.5 to 3");
  CHECK(dm_bt_round_shift(-5, 1) == -2, "-2.5 to -2");
  CHECK(dm_bt_round_shift(-6, 2) == -1, "-1.5 to -1");
  CHECK(dm_bt_round_shift(-7, 2) == -2, "-1.75 to -2");
  CHECK(dm_bt_round_shift(-7, 0) == -7, "k = 0 keeps z");

  // early tap on a hand-made vector, L 70: sum 4250, 66.4 rounds to 66
  static const int16_t y[4] = {10, -30, 50, 20};
  static const uint8_t sym[4] = {2, 0, 3, 1};
  int carry[3] = {-5, 40, 3};
  int64_t det = dm_bt_cdr_detect(y, sym, 4, NULL, 70, carry, 3);
  CHECK(det == 66 + 3, "early-tap detector %lld", (long long)det);
  CHECK(carry[0] == 20 && carry[1] == -70 && carry[2] == 1, "early-tap carried values");

  // late tap, d from entries 11, 2, 12 and 7: sum 2100, 32.8 rounds to 33
  static const int16_t table[16] = {-200, -190, -170, -160, -80, -70, -60, -50,
                                    50,   60,   70,   80,   160, 170, 190, 200};
  int late_carry[3] = {-5, 40, 3};
  det = dm_bt_cdr_detect(y, sym, 4, table, 70, late_carry, -2);
  CHECK(det == 33 - 2, "late-tap detector %lld", (long long)det);
  CHECK(late_carry[0] == 20 && late_carry[1] == -50 && late_carry[2] == 1,
        "late-tap carried values");

  // after rst_n, sum -96 is -1.5 and rounds up to -1
  static const int16_t y_tie[2] = {0, -32};
  static const uint8_t sym_tie[2] = {3, 2};
  int zero[3] = {0, 0, 0};
  CHECK(dm_bt_cdr_detect(y_tie, sym_tie, 2, NULL, 1, zero, 0) == -1, "tie rounds up");

  // late tap after rst_n, entries 4 and 1, sum 32 * 190
  static const int16_t y_first[2] = {32, 0};
  static const uint8_t sym_first[2] = {1, 0};
  int cleared[3] = {0, 0, 0};
  det = dm_bt_cdr_detect(y_first, sym_first, 2, table, 0, cleared, 0);
  CHECK(det == 95, "late tap after rst_n %lld", (long long)det);

  // update edge: clamp, no clamp, wrap both ways, frequency saturation
  int freq = 0;
  int32_t phase = 0;
  dm_bt_cdr_update(1 << 20, 3, 10, 4, 32, &freq, &phase);
  CHECK(freq == 1024 && phase == 32 * 4096, "clamped step, F %d PH %d", freq, phase);
  dm_bt_cdr_update(1000, 3, 10, 4, 32, &freq, &phase);
  CHECK(freq == 1025 && phase == 32 * 4096 + 125 + 4 * 1025, "P 125 plus 4 F, PH %d", phase);
  freq = 0;
  phase = 0x7FFFF - 99;
  dm_bt_cdr_update(300, 0, 31, 1, 32, &freq, &phase);
  CHECK(freq == 0 && phase == 200, "wrap upward, PH %d", phase);
  phase = 50;
  dm_bt_cdr_update(-300, 0, 31, 1, 32, &freq, &phase);
  CHECK(phase == 0x80000 - 250, "wrap downward, PH %d", phase);
  phase = 10000;
  dm_bt_cdr_update(-(1 << 24), 0, 31, 2, 2, &freq, &phase);
  CHECK(phase == 10000 - 2 * 4096, "negative clamp, PH %d", phase);
  freq = 32000;
  phase = 7;
  dm_bt_cdr_update(1 << 20, 31, 5, 1, 0, &freq, &phase);
  CHECK(freq == 32767 && phase == 7, "F saturates, MAX_STEP 0 holds PH");

  // search bins
  CHECK(dm_bt_freq_preset(0, 100) == 0 && dm_bt_freq_preset(1, 100) == 100 &&
        dm_bt_freq_preset(2, 100) == -100 && dm_bt_freq_preset(3, 100) == 200 &&
        dm_bt_freq_preset(4, 100) == -200, "bin presets");
  CHECK(dm_bt_freq_preset(13, 7046) == 32767 && dm_bt_freq_preset(14, 7046) == -32768,
        "presets saturate");

  // adaptation target, step and coefficient
  CHECK(dm_bt_adapt_target(64, 0, 3, 0) == 192, "t = 3L");
  CHECK(dm_bt_adapt_target(100, 128, 2, 0) == -50, "t = L (1 - 1.5)");
  CHECK(dm_bt_adapt_target(1, 128, 2, 1) == 1, "+0.5 rounds up");
  CHECK(dm_bt_adapt_target(1, 128, 1, 2) == 0, "-0.5 rounds up");
  CHECK(dm_bt_adapt_step(0, 1, 10, 12) == -160, "tap step");
  CHECK(dm_bt_adapt_step((1 << 25) - 10, -1, 127, 0) == (1 << 25) - 1, "tap saturates high");
  CHECK(dm_bt_adapt_step(-(1 << 25) + 10, 1, 127, 0) == -(1 << 25), "tap saturates low");
  CHECK(dm_bt_adapt_coef(3 * 65536 + 32768) == 4, "3.5 to 4");
  CHECK(dm_bt_adapt_coef(-32768) == 0, "-0.5 to 0");
  CHECK(dm_bt_adapt_coef(600 * 65536) == 511 && dm_bt_adapt_coef(-600 * 65536) == -512,
        "coefficient saturates");
}

// -----------------------------------------------------------------------------
// Loops on the lane
// -----------------------------------------------------------------------------
// Clean symbols through the identity FFE give y = 64 a, so the slicer and the
// MLSE decide right with full margin and the detector sum A is 0.
static const int8_t clean_sample[4] = {-48, -16, 16, 48};
static int8_t fed[128][DM_BT_LANES_MAX];

static uint32_t loop_access(rig_t *r, int write, uint32_t addr, uint32_t wdata) {
  uint32_t value = 0;
  int8_t *s = fed[(dm_bt_cycle(r->m) + 1) & 127];
  for (int p = 0; p < r->lanes; p++) s[p] = clean_sample[rng() & 3];
  rig_cycle(r, s, write, addr ? 1 : -1, addr, wdata, &value);
  return value;
}

static void loop_cycle(rig_t *r, uint32_t addr, uint32_t wdata) { loop_access(r, 1, addr, wdata); }

static int loop_write_err(rig_t *r, uint32_t addr, uint32_t wdata) {
  int8_t *s = fed[(dm_bt_cycle(r->m) + 1) & 127];
  for (int p = 0; p < r->lanes; p++) s[p] = clean_sample[rng() & 3];
  return rig_cycle(r, s, 1, 1, addr, wdata, NULL);
}

static uint32_t loop_read(rig_t *r, uint32_t addr) { return loop_access(r, 0, addr, 0); }

static void loop_quiet(rig_t *r, uint32_t addr, uint32_t wdata) {
  int8_t s[DM_BT_LANES_MAX];
  memset(s, 0, sizeof(s));
  rig_cycle(r, s, 1, addr ? 1 : -1, addr, wdata, NULL);
}

// Cycles until the state after an edge differs from the one before it
static int loop_until_change(rig_t *r, int limit) {
  int state = dm_bt_seq_state(r->m);
  for (int i = 1; i <= limit; i++) {
    loop_cycle(r, 0, 0);
    if (dm_bt_seq_state(r->m) != state) return i;
  }
  return -1;
}

// 16-cycle lock-test windows with a drift of one code, 4-vector LOS windows,
// short dwell and training, and one preset, the identity set, without ranking
static void loop_setup(rig_t *r, uint32_t seq_ctrl) {
  loop_cycle(r, DM_SEQ_RANK, DM_SEQ_RANK_RESET & ~DM_SEQ_RANK_COUNT_MASK);
  loop_cycle(r, DM_COEF_CMD, DM_COEF_CMD_PUBLISH);
  loop_cycle(r, DM_LOS_TIME, 0x010102);
  loop_cycle(r, DM_SEQ_LOCK, (100u << 16) | (1u << 8) | 4u);
  loop_cycle(r, DM_SEQ_TIME, (2u << 24) | (3u << 16) | (2u << 8) | 2u);
  loop_cycle(r, DM_SEQ_FREQ, (3u << 16) | 100u);
  loop_cycle(r, DM_SEQ_LIMIT, (2u << 8) | 4u);
  loop_cycle(r, DM_DP_CTRL, DM_DP_CTRL_THR_DERIVED);
  loop_cycle(r, DM_UPDATE, DM_UPDATE_APPLY);
  loop_cycle(r, DM_SEQ_CTRL, seq_ctrl);
}

static void set_margin(rig_t *r, int margin) {
  loop_cycle(r, DM_SLICER_CFG, 64u | (uint32_t)margin << 16);
  loop_cycle(r, DM_UPDATE, DM_UPDATE_APPLY);
}

static void test_seq_acquisition(void) {
  rig_t r;
  int16_t coef[32];
  rig_open(&r, 32);
  loop_setup(&r, 3);
  loop_cycle(&r, DM_ADAPT_INIT, 64u | 32u << 16);
  loop_cycle(&r, DM_STAGING_COEF(0), 240);
  loop_cycle(&r, DM_SHADOW_COEF(0), 256);
  loop_cycle(&r, DM_COEF_CMD, DM_COEF_CMD_PUBLISH);

  // LANE_EN is seen in the next cycle, which moves to wait at its edge
  loop_cycle(&r, DM_CTRL, DM_CTRL_LANE_EN);
  CHECK(dm_bt_seq_state(r.m) == 0, "disabled in the cycle after the write");
  loop_cycle(&r, 0, 0);
  CHECK(dm_bt_seq_state(r.m) == 1, "wait for signal");
  loop_cycle(&r, 0, 0);
  dm_bt_bank(r.m, 0, coef);
  CHECK(dm_bt_last_source(r.m) == DM_BT_SRC_SEQ_PRESET && coef[0] == 240, "preset load");

  // states last their window counts
  if (dm_bt_seq_state(r.m) == 1) loop_until_change(&r, 3000);
  CHECK(dm_bt_seq_state(r.m) == 2, "search once LOS clears");
  int n = loop_until_change(&r, 1000);
  CHECK(n == 32 && dm_bt_seq_state(r.m) == 3, "search for 2 windows, %d cycles", n);
  n = loop_until_change(&r, 1000);
  CHECK(n == 32 && dm_bt_seq_state(r.m) == 4, "phase lock for 2 good windows, %d cycles", n);
  n = loop_until_change(&r, 1000);
  CHECK(n == 48 && dm_bt_seq_state(r.m) == 5, "training for 3 windows, %d cycles", n);

  // MLSE enable: shadow commit, table INIT from L and ADAPT_INIT.ALPHA, path
  // moved after 64 cycles
  loop_cycle(&r, 0, 0);
  CHECK(dm_bt_last_source(r.m) == DM_BT_SRC_SEQ_SHADOW, "shadow commit at MLSE enable");
  loop_cycle(&r, 0, 0);
  CHECK(dm_bt_target_alpha(r.m) == 32, "alpha loaded in MLSE mode, got %d", dm_bt_target_alpha(r.m));

  // under host ownership the table waits for the committed set at the FFE output
  int table = 0, wait = 0;
  for (; wait < 20 && !table; wait++) {
    table = 1;
    for (int i = 0; i < 16; i++) table &= dm_bt_level_entry(r.m, i) == dm_bt_level_init_entry(64, 32, i);
    if (!table) loop_cycle(&r, 0, 0);
  }
  CHECK(table && wait == 12, "level table INIT with L 64 and alpha 32 after %d cycles", wait);
  for (int i = 0; i < 61 - (wait - 1); i++) loop_cycle(&r, 0, 0);
  CHECK(!(loop_read(&r, DM_STATUS) & DM_STATUS_PATH_MLSE), "path on the slicer in cycle 63");
  CHECK(loop_read(&r, DM_STATUS) & DM_STATUS_PATH_MLSE, "path moved in cycle 64");
  n = loop_until_change(&r, 1000);
  CHECK(n == 31 && dm_bt_seq_state(r.m) == 6, "locked 2 windows after the move, %d cycles", n);

  CHECK(loop_read(&r, DM_STATUS) & DM_STATUS_LOCKED, "STATUS.LOCKED");
  for (int i = 0; i < 40; i++) loop_cycle(&r, 0, 0);
  int64_t v;
  int mlse = 0;
  CHECK(dm_bt_late_tap(r.m, &v, NULL, NULL, NULL, &mlse) && mlse, "late tap from the MLSE");
  uint32_t lock_time = loop_read(&r, DM_SEQ_LOCK_TIME);
  CHECK(lock_time > 200 && lock_time < 4000, "SEQ_LOCK_TIME %u", lock_time);

  // host relock: one count, cause 5, interrupt bit 6
  loop_cycle(&r, DM_SEQ_CMD, 1);
  CHECK(dm_bt_seq_state(r.m) == 1, "relock to wait");
  uint32_t status = loop_read(&r, DM_SEQ_STATUS);
  CHECK(status == (1u | 5u << 4 | DM_SEQ_STATUS_LAST_VALID), "SEQ_STATUS 0x%x", status);
  CHECK(loop_read(&r, DM_SEQ_RELOCKS) == 1, "one relock");
  CHECK(loop_read(&r, DM_IRQ_STATUS) & DM_IRQ_RELOCK, "RELOCK interrupt");
  CHECK(dm_bt_target_alpha(r.m) == 0, "alpha 0 in slicer mode");

  // AUTO cleared: disabled in the cycle after it is seen
  loop_cycle(&r, DM_SEQ_CTRL, 2);
  loop_cycle(&r, 0, 0);
  CHECK(dm_bt_seq_state(r.m) == 0, "disabled");
  CHECK(!(loop_read(&r, DM_STATUS) & DM_STATUS_LOCKED), "not locked");
  dm_bt_free(r.m);
}

static void test_seq_causes(void) {
  rig_t r;
  rig_open(&r, 32);
  loop_setup(&r, 1);
  loop_cycle(&r, DM_CDR_CTRL, 32u << 8);
  set_margin(&r, 200);
  loop_cycle(&r, DM_CTRL, DM_CTRL_LANE_EN);
  CHECK(loop_until_change(&r, 10) == 1, "to wait");

  // every window bad: each bin presets F at the edge ending its first cycle,
  // and the search fails. With N = 1 and S = 0 every search cycle but a
  // bin's first decides an update, which the next edge writes, so PH steps
  // there by the F of its cycle, a preset at that edge notwithstanding.
  int state = 1, bin = 0, bins_seen = 0, ok = 1, last_state = 1, last_bin = 0, pending = 0;
  for (int i = 0; i < 3000 && !(state == 1 && dm_bt_seq_cause(r.m) == 2); i++) {
    int freq = dm_bt_cdr_freq(r.m), phase = dm_bt_cdr_phase(r.m);
    int first = state == 2 && (last_state != 2 || bin != last_bin);
    int entered = state;
    last_state = state;
    last_bin = bin;
    loop_cycle(&r, 0, 0);
    int want_phase = pending ? (phase + freq) & 0x7FFFF : phase;
    if (entered == 2 && first) {
      bins_seen++;
      ok &= dm_bt_cdr_freq(r.m) == dm_bt_freq_preset(bin, 100) && dm_bt_cdr_phase(r.m) == want_phase;
    } else if (entered == 2) {
      ok &= dm_bt_cdr_freq(r.m) == freq && dm_bt_cdr_phase(r.m) == want_phase;
    }
    pending = entered == 2 && !first;
    bin = dm_bt_seq_bin(r.m);
    state = dm_bt_seq_state(r.m);
  }
  CHECK(ok, "bin presets and phase steps");
  CHECK(dm_bt_seq_cause(r.m) == 2 && bins_seen == 3, "search failed after 3 bins (%d)", bins_seen);
  CHECK(dm_bt_seq_bin(r.m) == 2, "last bin tried");

  // loss of signal relocks from search, and wait holds while it lasts
  set_margin(&r, 16);
  CHECK(dm_bt_seq_state(r.m) == 2, "searching again");
  int n = 0;
  for (n = 0; n < 200 && dm_bt_seq_state(r.m) != 1; n++) loop_quiet(&r, 0, 0);
  CHECK(dm_bt_seq_state(r.m) == 1 && dm_bt_seq_cause(r.m) == 1, "LOS relock, cause %d",
        dm_bt_seq_cause(r.m));
  for (int i = 0; i < 50; i++) loop_quiet(&r, 0, 0);
  CHECK(dm_bt_seq_state(r.m) == 1, "wait holds during LOS");
  CHECK(dm_bt_seq_relocks(r.m) == 2, "two relocks");

  // phase lock times out when LOCK_GOOD is beyond PHASE_TIMEOUT
  loop_cycle(&r, DM_SEQ_TIME, (2u << 24) | (3u << 16) | (9u << 8) | 2u);
  while (dm_bt_seq_state(r.m) != 3 && dm_bt_cycle(r.m) < 20000) loop_cycle(&r, 0, 0);
  n = loop_until_change(&r, 1000);
  CHECK(n == 64 && dm_bt_seq_cause(r.m) == 3, "phase lock timeout after 4 windows, %d", n);

  // loss of lock in slicer mode after 2 bad windows in a row
  loop_cycle(&r, DM_SEQ_TIME, (2u << 24) | (3u << 16) | (2u << 8) | 2u);
  while (dm_bt_seq_state(r.m) != 6 && dm_bt_cycle(r.m) < 20000) loop_cycle(&r, 0, 0);
  CHECK(dm_bt_seq_state(r.m) == 6 && dm_bt_target_alpha(r.m) == 0, "locked from training");
  set_margin(&r, 200);
  n = loop_until_change(&r, 1000);
  CHECK(dm_bt_seq_cause(r.m) == 4 && n <= 48 && n > 16, "loss of lock, %d cycles", n);

  // rst_n clears the sequencer status
  r.rst_n = 0;
  loop_cycle(&r, 0, 0);
  r.rst_n = 1;
  CHECK(dm_bt_seq_state(r.m) == 0 && dm_bt_seq_cause(r.m) == 0 && dm_bt_seq_relocks(r.m) == 0,
        "rst_n clears SEQ_STATUS and SEQ_RELOCKS");
  dm_bt_free(r.m);
}

// CDR_OFFSET alone drives the loop. With N = 4 and KP_ACQ 3 an OFFSET of 2048
// gives P = 1024 at every update, so D = 4096 in every 16-cycle window.
static void test_lock_drift(void) {
  rig_t r;
  rig_open(&r, 32);
  loop_setup(&r, 1);
  loop_cycle(&r, DM_CDR_GAIN, (13u << 24) | (5u << 16) | (10u << 8) | 3u);
  loop_cycle(&r, DM_CDR_OFFSET, 2048);
  loop_cycle(&r, DM_CTRL, DM_CTRL_LANE_EN);
  while (dm_bt_seq_state(r.m) != 3 && dm_bt_cycle(r.m) < 5000) loop_cycle(&r, 0, 0);
  CHECK(dm_bt_seq_state(r.m) == 3 && dm_bt_seq_bin(r.m) == 0 && dm_bt_seq_relocks(r.m) == 0,
        "|D| of 4096 DRIFT is good");

  // one more unit of offset makes P 1025, and phase lock times out
  loop_cycle(&r, DM_CDR_OFFSET, 2049);
  int n = loop_until_change(&r, 1000);
  CHECK(dm_bt_seq_state(r.m) == 1 && dm_bt_seq_cause(r.m) == 3, "D of 4100 is bad, cause %d",
        dm_bt_seq_cause(r.m));
  CHECK(n > 48 && n <= 64, "timeout after 4 windows, %d cycles", n);

  // the bound holds on the negative side, P = -1024
  loop_cycle(&r, DM_CDR_OFFSET, 0xFFFFu & (uint32_t)-2049);
  while (dm_bt_seq_state(r.m) != 4 && dm_bt_cycle(r.m) < 8000) loop_cycle(&r, 0, 0);
  CHECK(dm_bt_seq_state(r.m) == 4, "D of -4096 is good");

  // DRIFT at 0 rejects every window with an update
  loop_cycle(&r, DM_SEQ_LOCK, (100u << 16) | 4u);
  loop_cycle(&r, DM_SEQ_CMD, 1);
  while (dm_bt_seq_state(r.m) != 3 && dm_bt_seq_relocks(r.m) < 3 && dm_bt_cycle(r.m) < 12000)
    loop_cycle(&r, 0, 0);
  CHECK(dm_bt_seq_cause(r.m) == 2 && dm_bt_seq_state(r.m) != 3, "search fails with DRIFT 0");
  dm_bt_free(r.m);
}

// CDR_OFFSET alone drives the loop, det = OFFSET in every cycle, N = 1
static void test_cdr_lane(void) {
  rig_t r;
  rig_open(&r, 32);
  loop_setup(&r, 1);
  loop_cycle(&r, DM_SEQ_TIME, (2u << 24) | (200u << 16) | (2u << 8) | 2u);
  loop_cycle(&r, DM_CDR_GAIN, (2u << 24) | (5u << 16) | (10u << 8) | 3u);
  loop_cycle(&r, DM_CDR_OFFSET, 1000);
  loop_cycle(&r, DM_CDR_CTRL, 1u << 8);
  // AUTO without LANE_EN: PH takes PI_MANUAL at the edge ending the cycle
  // after the write, and pi_code shows PH in cycle t + 3
  loop_cycle(&r, DM_PI_MANUAL, 77);
  int codes_seen[3];
  for (int i = 0; i < 3; i++) {
    loop_cycle(&r, 0, 0);
    codes_seen[i] = dm_bt_pi_code(r.m);
  }
  CHECK(dm_bt_cdr_phase(r.m) == 77 << 12, "PH follows PI_MANUAL");
  CHECK(codes_seen[0] == 0 && codes_seen[1] == 0 && codes_seen[2] == 77,
        "pi_code from PH, got %d %d %d", codes_seen[0], codes_seen[1], codes_seen[2]);

  // AUTO at 0: pi_code follows PI_MANUAL in cycle t + 2
  loop_cycle(&r, DM_SEQ_CTRL, 0);
  loop_cycle(&r, DM_PI_MANUAL, 40);
  for (int i = 0; i < 3; i++) {
    loop_cycle(&r, 0, 0);
    codes_seen[i] = dm_bt_pi_code(r.m);
  }
  CHECK(codes_seen[0] == 77 && codes_seen[1] == 40, "pi_code from PI_MANUAL, got %d %d",
        codes_seen[0], codes_seen[1]);
  loop_cycle(&r, DM_SEQ_CTRL, 1);
  loop_cycle(&r, DM_CTRL, DM_CTRL_LANE_EN);
  while (dm_bt_seq_state(r.m) != 4 && dm_bt_cycle(r.m) < 5000) loop_cycle(&r, 0, 0);
  CHECK(dm_bt_seq_state(r.m) == 4, "training");

  // The tracking gains act from the write edge two cycles after the first
  // training cycle
  loop_cycle(&r, 0, 0);
  loop_cycle(&r, 0, 0);
  int ok = 1, clamped = 0, wrapped = 0, code_ok = 1;
  int codes[600];
  for (int i = 0; i < 600; i++) {
    int freq = dm_bt_cdr_freq(r.m), phase = dm_bt_cdr_phase(r.m);
    loop_cycle(&r, 0, 0);
    if (i >= 2) code_ok &= dm_bt_pi_code(r.m) == codes[i - 2];
    int want_freq = freq + 250 > 32767 ? 32767 : freq + 250;
    int step = 31 + want_freq > 4096 ? 4096 : 31 + want_freq;
    clamped |= step == 4096;
    wrapped |= phase + step >= 0x80000;
    ok &= dm_bt_cdr_freq(r.m) == want_freq && dm_bt_cdr_phase(r.m) == ((phase + step) & 0x7FFFF);
    codes[i] = dm_bt_cdr_phase(r.m) >> 12;
  }
  CHECK(ok && clamped && wrapped, "tracking updates with clamp and wrap");
  CHECK(code_ok, "pi_code two cycles after the edge");

  // FREEZE stops the updates, and CDR_FREQ and CDR_PHASE read the state
  loop_cycle(&r, DM_CDR_CTRL, (1u << 8) | 1u);
  loop_cycle(&r, 0, 0);
  int freq = dm_bt_cdr_freq(r.m), phase = dm_bt_cdr_phase(r.m);
  loop_cycle(&r, 0, 0);
  CHECK(dm_bt_cdr_freq(r.m) == freq && dm_bt_cdr_phase(r.m) == phase, "frozen");
  CHECK(loop_read(&r, DM_CDR_PHASE) == (uint32_t)phase, "CDR_PHASE");
  CHECK(loop_read(&r, DM_CDR_FREQ) == ((uint32_t)freq & 0xFFFF), "CDR_FREQ");

  // N taken in every cycle: after a switch from N = 1 to N = 4 the sum runs
  // from the last update edge, so every update after the first sums 4 cycles,
  // S = 4000 and P = 125, with I held at 0 by KI_TRK 20. N is taken one cycle
  // ahead and each update is written one edge later, so the last two updates
  // with N = 1 land in the two cycles after the switch.
  loop_cycle(&r, DM_CTRL, 0);
  loop_cycle(&r, DM_CDR_CTRL, 1u << 8);
  loop_cycle(&r, DM_CTRL, DM_CTRL_LANE_EN);
  while (dm_bt_seq_state(r.m) != 4 && dm_bt_cycle(r.m) < 12000) loop_cycle(&r, 0, 0);
  loop_cycle(&r, DM_CDR_GAIN, (20u << 24) | (5u << 16) | (10u << 8) | 3u);
  loop_cycle(&r, 0, 0);
  loop_cycle(&r, DM_CDR_CTRL, (32u << 8) | (2u << 4));
  loop_cycle(&r, 0, 0);
  loop_cycle(&r, 0, 0);
  freq = dm_bt_cdr_freq(r.m);
  int updates = 0, step_ok = 1, last_update = -1, spacing_ok = 1;
  for (int i = 0; i < 13; i++) {
    phase = dm_bt_cdr_phase(r.m);
    loop_cycle(&r, 0, 0);
    int moved = (dm_bt_cdr_phase(r.m) - phase) & 0x7FFFF;
    if (moved) {
      if (updates > 0) step_ok &= moved == 125 + 4 * freq;
      spacing_ok &= last_update < 0 || i - last_update == 4;
      last_update = i;
      updates++;
    }
  }
  CHECK(dm_bt_seq_state(r.m) == 4 && dm_bt_cdr_freq(r.m) == freq, "training, F held at %d", freq);
  CHECK(updates >= 3 && spacing_ok, "updates every 4 cycles, %d seen", updates);
  CHECK(step_ok, "each later update steps by 125 + 4 F");
  dm_bt_free(r.m);
}

// Adaptation with the sequencer disabled: targets L = 60 against y = 64 a
static void test_adaptation(void) {
  rig_t r;
  int16_t coef[32];
  rig_open(&r, 32);
  loop_cycle(&r, DM_ADAPT_INIT, 60);
  loop_cycle(&r, DM_ADAPT_CTRL, (6u << 12) | (4u << 8) | (12u << 4) | 2u);
  loop_cycle(&r, DM_CTRL, DM_CTRL_COEF_OWNER);
  r.rst_n = 0;
  loop_cycle(&r, 0, 0);
  loop_cycle(&r, 0, 0);
  r.rst_n = 1;
  int64_t first = dm_bt_cycle(r.m) + 1;
  CHECK(dm_bt_target_scale(r.m) == 60, "LA loaded by rst_n");

  int32_t acc[32] = {0};
  int32_t scale_acc = 60 * 256;
  uint32_t updates = 0;
  int32_t tied_pending = 0;
  int acc_ok = 1, scale_ok = 1, count_ok = 1, write_ok = 1;
  for (int64_t c = first; c < first + 159; c++) {
    int step = (int)((c - first) & 63);
    int written = step ? dm_bt_adapt_coef(acc[step & 31]) : 256;
    int32_t tied_step = 0;
    if (c - first >= 64) {
      int64_t v = c - 60;
      int p = 1 + (int)((v - first) % 31);
      int level = fed[v & 127][p] / 16;
      int error = (64 - (scale_acc >> 8)) * level;
      int s = error > 0 ? 1 : (error < 0 ? -1 : 0);
      for (int k = 1; k < 32; k++) {
        int q = p - k;
        int w = q >= 0 ? fed[v & 127][q] : (v - 1 >= first ? fed[(v - 1) & 127][q + 32] : 0);
        if (k == 1) tied_step = -s * w * 16;
        else acc[k] -= s * w * 16;
      }
      scale_acc += s * (level > 0 ? 1 : -1) * 16;
      updates++;
    }

    // tap C + 1 (tap 1 here) takes its step one edge late
    acc[1] += tied_pending;
    tied_pending = tied_step;
    loop_cycle(&r, 0, 0);
    for (int k = 1; k < 32; k++) acc_ok &= dm_bt_adapt_acc(r.m, k) == acc[k];
    scale_ok &= dm_bt_target_scale(r.m) == scale_acc >> 8;
    count_ok &= dm_bt_adapt_updates(r.m) == updates;
    if (c - first >= 64 && step < 32) {
      dm_bt_bank(r.m, 1, coef);
      write_ok &= coef[step] == written;
    }
    if (c - first == 97) {
      CHECK(dm_bt_last_source(r.m) == DM_BT_SRC_ADAPT && dm_bt_commit_count(r.m) == 1,
            "adaptation commit at m = 33");
    }
    if (c - first == 96) CHECK(dm_bt_commit_count(r.m) == 0, "no commit before m = 33");
  }
  CHECK(updates == 95 && scale_acc == 64 * 256, "reference ran to L 64");
  CHECK(acc_ok, "tap accumulators");
  CHECK(scale_ok, "target scale");
  CHECK(count_ok, "ADAPT_UPDATES");
  CHECK(write_ok, "shadow taps written one per cycle");
  CHECK(rig_read(&r, NULL, DM_ADAPT_UPDATES, NULL) >= 95, "ADAPT_UPDATES reads");

  // a host commit is refused, FREEZE stops the updates
  CHECK(rig_write(&r, NULL, DM_COEF_CMD, DM_COEF_CMD_COMMIT), "host commit refused");
  loop_cycle(&r, DM_ADAPT_CTRL, (6u << 12) | (4u << 8) | (12u << 4) | 3u);
  uint32_t frozen = dm_bt_adapt_updates(r.m);
  for (int i = 0; i < 100; i++) loop_cycle(&r, 0, 0);
  CHECK(dm_bt_adapt_updates(r.m) == frozen, "frozen");
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// Preset ranking, search over the order and early fail
// -----------------------------------------------------------------------------
static void publish_main(rig_t *r, int index, int main_tap) {
  loop_cycle(r, DM_STAGING_COEF(0), (uint32_t)main_tap);
  loop_cycle(r, DM_COEF_CMD, DM_COEF_CMD_PUBLISH | (uint32_t)index << DM_COEF_CMD_INDEX_LSB);
}

static uint32_t order_word(const int *order) {
  return (uint32_t)(order[0] | order[1] << 2 | order[2] << 4 | order[3] << 6);
}

// Runs a ranking from timer value n to its end. Returns its length, and
// checks the slot loads and the phase steps of STEP codes at every fourth edge.
static int run_ranking(rig_t *r, int n, int *steps, int *loads_ok) {
  *steps = 0;
  *loads_ok = 1;
  int phase_ok = 1;
  for (; n < 1000 && dm_bt_seq_state(r->m) == DM_STATE_RANK; n++) {
    int phase = dm_bt_cdr_phase(r->m);
    loop_cycle(r, 0, 0);
    int moved = (dm_bt_cdr_phase(r->m) - phase) & 0x7FFFF;
    if (moved) (*steps)++;
    phase_ok &= (moved == 0 || moved == 3 << 12) && dm_bt_cdr_freq(r->m) == 0;
    if ((n & 31) == 0)
      *loads_ok &= dm_bt_seq_preset(r->m) == n / 32 && dm_bt_last_source(r->m) == DM_BT_SRC_SEQ_PRESET;
  }
  if (!phase_ok) *steps = -1;
  return n;
}

static void test_seq_ranking(void) {
  rig_t r;
  int steps, loads_ok;
  rig_open(&r, 32);
  loop_setup(&r, DM_SEQ_CTRL_AUTO);

  // Four slots of 32 cycles, STEP 3. Preset 0 gives y = 0, every position
  // unreliable, 1 and 3 the identity set and 2 a main tap of 200, whose
  // outer levels leave the bounds.
  loop_cycle(&r, DM_SEQ_RANK, 4u | 4u << DM_SEQ_RANK_LOG2_LSB | 3u << DM_SEQ_RANK_STEP_LSB);
  publish_main(&r, 0, 0);
  publish_main(&r, 1, 256);
  publish_main(&r, 2, 200);
  publish_main(&r, 3, 256);
  loop_cycle(&r, DM_CTRL, DM_CTRL_LANE_EN);
  for (int i = 0; i < 3000 && dm_bt_seq_state(r.m) != DM_STATE_RANK; i++) loop_cycle(&r, 0, 0);
  CHECK(dm_bt_seq_state(r.m) == DM_STATE_RANK && dm_bt_seq_preset(r.m) == 0, "ranking after wait");
  loop_cycle(&r, 0, 0);
  CHECK(dm_bt_seq_preset(r.m) == 0 && dm_bt_last_source(r.m) == DM_BT_SRC_SEQ_PRESET, "slot 0 load");
  CHECK((loop_read(&r, DM_SEQ_STATUS) & DM_SEQ_STATUS_STATE_MASK) == DM_STATE_RANK &&
        (loop_read(&r, DM_STATUS) & DM_STATUS_SEQ_BANK), "STATE 7 and the bank held");
  CHECK(loop_write_err(&r, DM_COEF_CMD, DM_COEF_CMD_COMMIT), "commit refused in ranking");
  int n = run_ranking(&r, 4, &steps, &loads_ok);
  CHECK(n == 128 && dm_bt_seq_state(r.m) == DM_STATE_FREQ_SEARCH, "ranking of 4 slots, %d cycles", n);
  CHECK(loads_ok, "one preset load per slot");
  CHECK(steps == 30 || steps == 31, "PH stepped by STEP codes at each write edge, %d steps", steps);

  // scores over the second half of every slot, ascending order
  int s0 = dm_bt_seq_score(r.m, 0), s1 = dm_bt_seq_score(r.m, 1);
  int s2 = dm_bt_seq_score(r.m, 2), s3 = dm_bt_seq_score(r.m, 3);
  CHECK(s0 == 512 && s1 == 0 && s3 == 0 && s2 > 0 && s2 < 512, "scores %d %d %d %d", s0, s1, s2, s3);
  CHECK(loop_read(&r, DM_SEQ_SCORE01) == 512u && loop_read(&r, DM_SEQ_SCORE23) == (uint32_t)s2,
        "SEQ_SCORE01 and SEQ_SCORE23");
  static const int ranked[4] = {1, 3, 2, 0};
  uint32_t status = loop_read(&r, DM_SEQ_STATUS);
  CHECK((status & DM_SEQ_STATUS_ORDER_MASK) >> DM_SEQ_STATUS_ORDER_LSB == order_word(ranked),
        "order 1 3 2 0, SEQ_STATUS 0x%08x", status);
  CHECK((status & DM_SEQ_STATUS_PRESET_MASK) >> DM_SEQ_STATUS_PRESET_LSB == 1 &&
        !(status & DM_SEQ_STATUS_LAST_VALID), "search on preset 1, nothing locked yet");

  // lock with preset 1, which becomes the last locked
  while (dm_bt_seq_state(r.m) != DM_STATE_LOCKED && dm_bt_cycle(r.m) < 20000) loop_cycle(&r, 0, 0);
  CHECK(dm_bt_seq_state(r.m) == DM_STATE_LOCKED && dm_bt_seq_last(r.m) == 1, "locked with preset 1");
  CHECK(!(loop_read(&r, DM_STATUS) & DM_STATUS_SEQ_BANK), "no hold in locked");

  // Preset 1 is made unusable and scores worst, yet goes first as the last
  // locked, and the first cycle of wait loads it. Its bins fail early once
  // their first window has ended, and preset 3 locks.
  publish_main(&r, 1, 0);
  loop_cycle(&r, DM_SEQ_EARLY, 1u << DM_SEQ_EARLY_START_LSB | 50u);
  loop_cycle(&r, DM_SEQ_CMD, DM_SEQ_CMD_RELOCK);
  CHECK(dm_bt_seq_state(r.m) == DM_STATE_WAIT_SIGNAL, "relock");
  loop_cycle(&r, 0, 0);
  CHECK(dm_bt_seq_preset(r.m) == 1 && dm_bt_last_source(r.m) == DM_BT_SRC_SEQ_PRESET,
        "wait loads the last locked preset");
  for (int i = 0; i < 3000 && dm_bt_seq_state(r.m) != DM_STATE_RANK; i++) loop_cycle(&r, 0, 0);
  run_ranking(&r, 0, &steps, &loads_ok);
  CHECK(dm_bt_seq_score(r.m, 1) == 512, "preset 1 scores worst");
  static const int reordered[4] = {1, 3, 2, 0};
  int order[4];
  for (int i = 0; i < 4; i++) order[i] = dm_bt_seq_order(r.m, i);
  CHECK(order_word(order) == order_word(reordered), "last locked first");
  n = 0;
  while (n < 1000 && (n == 0 || dm_bt_seq_preset(r.m) != 3)) {
    loop_cycle(&r, 0, 0);
    n++;
  }
  CHECK(n == 55 && dm_bt_seq_bin(r.m) == 0, "three bins of 18 cycles, next preset after %d", n);
  while (dm_bt_seq_state(r.m) != DM_STATE_LOCKED && dm_bt_cycle(r.m) < 30000) loop_cycle(&r, 0, 0);
  CHECK(dm_bt_seq_last(r.m) == 3 && dm_bt_seq_relocks(r.m) == 1, "locked with preset 3");

  // every preset failing relocks with cause SEARCH
  publish_main(&r, 0, 0);
  publish_main(&r, 2, 0);
  publish_main(&r, 3, 0);
  loop_cycle(&r, DM_SEQ_CMD, DM_SEQ_CMD_RELOCK);
  while (dm_bt_seq_relocks(r.m) < 3 && dm_bt_cycle(r.m) < 40000) loop_cycle(&r, 0, 0);
  static const int tied[4] = {3, 0, 1, 2};
  for (int i = 0; i < 4; i++) order[i] = dm_bt_seq_order(r.m, i);
  CHECK(dm_bt_seq_cause(r.m) == DM_CAUSE_SEARCH && dm_bt_seq_preset(r.m) == 2 &&
        order_word(order) == order_word(tied),
        "search over 3 0 1 2 failed, cause %d, last preset %d", dm_bt_seq_cause(r.m),
        dm_bt_seq_preset(r.m));

  // rst_n clears the list state
  r.rst_n = 0;
  loop_cycle(&r, 0, 0);
  r.rst_n = 1;
  CHECK(dm_bt_seq_last(r.m) < 0 && dm_bt_seq_score(r.m, 1) == 0 && dm_bt_seq_order(r.m, 0) == 0,
        "rst_n clears LAST, scores and order");
  dm_bt_free(r.m);
}

static void test_regs_loops(void) {
  rig_t r;
  int err;
  rig_open(&r, 32);
  static const struct {
    uint32_t addr;
    uint32_t reset;
    uint32_t mask;
  } rw[] = {
    {DM_CDR_CTRL, 0x00002020u, 0x00003F71u},   {DM_CDR_GAIN, 0x0D050902u, 0x1F1F1F1Fu},
    {DM_CDR_OFFSET, 0, 0x0000FFFFu},           {DM_ADAPT_CTRL, 0x383386C2u, 0xFFFFFFF7u},
    {DM_ADAPT_INIT, 0x00000040u, 0x00FF01FFu}, {DM_SEQ_CTRL, 0x0000000Au, 0x0000000Fu},
    {DM_SEQ_LOCK, 0x04CD1008u, 0xFFFFFF0Fu},   {DM_SEQ_FREQ, 0x000B0DACu, 0x000FFFFFu},
    {DM_SEQ_TIME, 0x04100208u, 0xFFFFFFFFu},   {DM_SEQ_LIMIT, 0x00000410u, 0x0000FFFFu},
    {DM_SEQ_RANK, DM_SEQ_RANK_RESET, 0x00003FF7u}, {DM_SEQ_EARLY, DM_SEQ_EARLY_RESET, 0x00FFFFFFu},
  };
  for (unsigned i = 0; i < sizeof(rw) / sizeof(rw[0]); i++) {
    CHECK(rig_read(&r, NULL, rw[i].addr, &err) == rw[i].reset && !err, "reset of 0x%03x", rw[i].addr);
    rig_write(&r, NULL, rw[i].addr, 0xFFFFFFFFu);
    CHECK(rig_read(&r, NULL, rw[i].addr, NULL) == rw[i].mask, "bits of 0x%03x", rw[i].addr);
  }
  static const uint32_t ro[] = {DM_CDR_FREQ, DM_CDR_PHASE, DM_ADAPT_TARGET, DM_ADAPT_UPDATES,
                                DM_SEQ_STATUS, DM_SEQ_RELOCKS, DM_SEQ_LOCK_TIME,
                                DM_SEQ_SCORE01, DM_SEQ_SCORE23};
  for (unsigned i = 0; i < sizeof(ro) / sizeof(ro[0]); i++)
    CHECK(rig_write(&r, NULL, ro[i], 1), "0x%03x is read-only", ro[i]);
  CHECK(rig_read(&r, NULL, DM_ADAPT_TARGET, NULL) == 0x40, "ADAPT_TARGET reset");
  CHECK(!rig_write(&r, NULL, DM_SEQ_CMD, 1) && rig_read(&r, NULL, DM_SEQ_CMD, NULL) == 0,
        "relock while disabled is no error and no relock");
  CHECK(dm_bt_seq_relocks(r.m) == 0, "no relock while disabled");
  static const uint32_t holes[] = {0x414, 0x4FC, 0x510, 0x5FC, 0x634, 0x6FC};
  for (unsigned i = 0; i < sizeof(holes) / sizeof(holes[0]); i++) {
    CHECK(rig_read(&r, NULL, holes[i], &err) == 0 && err, "read 0x%03x errs", holes[i]);
    CHECK(rig_write(&r, NULL, holes[i], 1), "write 0x%03x errs", holes[i]);
  }
  rig_write(&r, NULL, DM_IRQ_ENABLE, 0xFFFFFFFFu);
  CHECK(rig_read(&r, NULL, DM_IRQ_ENABLE, NULL) == 0x7F, "IRQ_ENABLE 6:0");
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// TI-ADC calibration and monitor registers
// -----------------------------------------------------------------------------
#define UNITS               (DM_BT_OPT_TICAL | DM_BT_OPT_MONITOR)
#define CAL_WIN(w)          ((uint32_t)(w) << DM_CAL_CTRL_WIN_LOG2_LSB)
#define CAL_STEPS(o, g, t)  ((uint32_t)(o) << 16 | (uint32_t)(g) << 20 | (uint32_t)(t) << 24)
#define CAL_ALL_EN          (DM_CAL_CTRL_OFFSET_EN | DM_CAL_CTRL_GAIN_EN | DM_CAL_CTRL_SKEW_EN)
#define CAL_PROCESS         72

static void test_regs_units(void) {
  rig_t r;
  int err;
  rig_open(&r, 32);
  static const struct {
    uint32_t addr;
    uint32_t reset;
    uint32_t mask;
  } rw[] = {
    {DM_CAL_CTRL, 0x02220CF0u, 0x07770FF3u},   {DM_CAL_SAT, 0x01000078u, 0xFFFF00FFu},
    {DM_CAL_SLICE(0), 0x02000000u, 0x83FF3FFFu}, {DM_CAL_SLICE(31), 0x02000000u, 0x83FF3FFFu},
    {DM_HIST_CFG, 0x00102200u, 0x001F73FFu},   {DM_HIST_POS, 0x0001FF00u, 0x00FFFFFFu},
    {DM_SNR_CFG, 0x00000010u, 0x0000001Fu},    {DM_HIST_INDEX, 0, 0x000000FFu},
  };
  static const uint32_t ro[] = {DM_CAL_STATUS, DM_CAL_SATURATED, DM_CAL_UPDATES, DM_CAL_VALUE(0),
                                DM_CAL_VALUE(31), DM_HIST_STATUS, DM_HIST_DATA, DM_MON_VECTORS,
                                DM_MON_LOS_EVENTS, DM_SNR_SIGNAL_LO, DM_SNR_ERROR_HI, DM_SNR_RESULT};
  static const uint32_t holes[] = {0x814, 0x87C, 0x980, 0x9FC, 0xA18, 0xA1C, 0xA24,
                                   0xA3C, 0xA78, 0xAFC};

  // kept ranges until the units are in the lane
  CHECK(rig_read(&r, NULL, DM_CAL_CTRL, &err) == 0 && err, "calibration range kept");
  CHECK(rig_read(&r, NULL, DM_HIST_CFG, &err) == 0 && err, "monitor range kept");
  dm_bt_set_options(r.m, UNITS);

  for (unsigned i = 0; i < sizeof(rw) / sizeof(rw[0]); i++) {
    CHECK(rig_read(&r, NULL, rw[i].addr, &err) == rw[i].reset && !err, "reset of 0x%03x", rw[i].addr);
    CHECK(!rig_write(&r, NULL, rw[i].addr, 0xFFFFFFFFu), "write 0x%03x", rw[i].addr);
    CHECK(rig_read(&r, NULL, rw[i].addr, NULL) == rw[i].mask, "bits of 0x%03x", rw[i].addr);
  }
  CHECK(rig_read(&r, NULL, DM_CAL_VALUE(5), &err) == DM_CAL_VALUE_RESET && !err, "CAL_VALUE reset");
  CHECK(rig_read(&r, NULL, DM_CAL_STATUS, &err) == 0 && !err, "CAL_STATUS reset");
  CHECK(rig_read(&r, NULL, DM_HIST_STATUS, &err) == DM_HIST_IDLE && !err, "histogram idle");
  CHECK(rig_read(&r, NULL, DM_MON_CMD, &err) == 0 && !err, "MON_CMD reads 0");
  for (unsigned i = 0; i < sizeof(ro) / sizeof(ro[0]); i++)
    CHECK(rig_write(&r, NULL, ro[i], 1), "0x%03x is read-only", ro[i]);
  for (unsigned i = 0; i < sizeof(holes) / sizeof(holes[0]); i++) {
    CHECK(rig_read(&r, NULL, holes[i], &err) == 0 && err, "read 0x%03x errs", holes[i]);
    CHECK(rig_write(&r, NULL, holes[i], 1), "write 0x%03x errs", holes[i]);
  }

  // CAL_VALUE reads the trim sign-extended within its byte
  rig_write(&r, NULL, DM_CAL_CTRL, DM_CAL_CTRL_RESET);
  rig_write(&r, NULL, DM_CAL_SLICE(3), 300u << 16 | 0x3Bu << 8 | 0xFDu);
  rig_idle(&r, NULL, 2);
  CHECK(rig_read(&r, NULL, DM_CAL_VALUE(3), NULL) == (300u << 16 | 0xFBu << 8 | 0xFDu),
        "CAL_VALUE of offset -3, trim -5, gain 300");
  CHECK(rig_read(&r, NULL, DM_CAL_SLICE(3), NULL) == (300u << 16 | 0x3Bu << 8 | 0xFDu),
        "CAL_SLICE reads the trim unextended");
  CHECK(dm_bt_cal_offset(r.m, 3) == -3 && dm_bt_cal_trim(r.m, 3) == -5 &&
        dm_bt_cal_gain(r.m, 3) == 300, "ports load from CAL_SLICE while disabled");
  CHECK(dm_bt_skew_trim(r.m, 3) == 0, "skew_trim follows SKEW_TRIM while disabled");

  // rst_n keeps the settings and clears HIST_INDEX, presetn restores them
  rig_write(&r, NULL, DM_HIST_INDEX, 77);
  r.rst_n = 0;
  rig_idle(&r, NULL, 1);
  r.rst_n = 1;
  CHECK(rig_read(&r, NULL, DM_HIST_INDEX, NULL) == 0, "HIST_INDEX cleared by rst_n");
  CHECK(rig_read(&r, NULL, DM_HIST_CFG, NULL) == 0x001F73FFu, "HIST_CFG kept through rst_n");
  CHECK(rig_read(&r, NULL, DM_CAL_SLICE(3), NULL) != DM_CAL_SLICE_RESET, "CAL_SLICE kept");
  r.presetn = 0;
  rig_idle(&r, NULL, 1);
  r.presetn = 1;
  CHECK(rig_read(&r, NULL, DM_HIST_CFG, NULL) == DM_HIST_CFG_RESET, "HIST_CFG reset by presetn");
  CHECK(rig_read(&r, NULL, DM_CAL_CTRL, NULL) == DM_CAL_CTRL_RESET, "CAL_CTRL reset by presetn");
  rig_idle(&r, NULL, 1);
  CHECK(dm_bt_cal_offset(r.m, 3) == 0 && dm_bt_cal_gain(r.m, 3) == 512, "slice loads its reset");
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// TI-ADC calibration rules
// -----------------------------------------------------------------------------
typedef struct {
  int offset[32];
  int gain[32];
  int trim[32];
} cal_state_t;

typedef struct {
  int64_t error[32];
  int64_t mag[32];
  int64_t skew[32];
  int64_t hits[32];
} cal_sums_t;

static int8_t cal_fed[256][DM_BT_LANES_MAX];

static int cal_port(int state) { return (state + 8) >> 4; }

static int cal_sign(int64_t value) { return value > 0 ? 1 : (value < 0 ? -1 : 0); }

static int cal_clamp(int value, int lo, int hi) { return value < lo ? lo : (value > hi ? hi : value); }

static void cal_load(cal_state_t *st, int s, uint32_t word) {
  st->offset[s] = 16 * (int)(int8_t)(word & 0xFF);
  st->trim[s] = 16 * (((int)(word >> 8 & 0x3F) ^ 0x20) - 0x20);
  st->gain[s] = 16 * (int)(word >> 16 & 0x3FF);
}

// Slice 7 near full scale, the others at amplitudes that differ per slice
static void cal_cycle(rig_t *r, int write, uint32_t addr, uint32_t wdata) {
  int8_t *s = cal_fed[(dm_bt_cycle(r->m) + 1) & 255];
  for (int p = 0; p < r->lanes; p++) {
    int x = ((int)(rng() % 161) - 80) * (20 + (p & 31) % 5) / 24;
    if ((p & 31) == 7) x = (rng() & 1) ? 112 + (int)(rng() % 16) : -112 - (int)(rng() % 17);
    s[p] = (int8_t)x;
  }
  rig_cycle(r, s, write, addr ? 1 : -1, addr, wdata, NULL);
}

// Runs until cycle last has ended and reports whether LOS was 1 in any
// cycle from first on
static int cal_run(rig_t *r, int64_t first, int64_t last) {
  int los = 0;
  while (dm_bt_cycle(r->m) < last) {
    cal_cycle(r, 0, 0, 0);
    if (dm_bt_cycle(r->m) >= first) los |= dm_bt_los(r->m);
  }
  return los;
}

// Sums of the terms of cycles start to start + length - 1, from the ingress
// output of the model
static void cal_sums(const dm_bt_t *m, int64_t start, int length, int64_t first_valid, int level,
                     int hit_level, cal_sums_t *sum) {
  int lanes = dm_bt_lanes(m);
  int8_t before[DM_BT_LANES_MAX], now[DM_BT_LANES_MAX], after[DM_BT_LANES_MAX];
  memset(sum, 0, sizeof(*sum));
  for (int64_t t = start; t < start + length; t++) {
    if (t < first_valid) continue;
    dm_bt_vector_ingress(m, t - 6, before);
    dm_bt_vector_ingress(m, t - 5, now);
    dm_bt_vector_ingress(m, t - 4, after);
    for (int s = 0; s < 32; s++) {
      int x = now[s];
      int prev = s ? now[s - 1] : before[lanes - 1];
      int next = s + 1 < lanes ? now[s + 1] : after[0];
      int a = x >= 2 * level ? 3 : x >= 0 ? 1 : x >= -2 * level ? -1 : -3;
      int e = x - level * a;
      sum->error[s] += e;
      sum->mag[s] += abs(x);
      sum->skew[s] += (next >= 0 && prev < 0) ? e : (next < 0 && prev >= 0) ? -e : 0;
      sum->hits[s] += abs(x) >= hit_level;
    }
  }
}

static int cal_level(const cal_sums_t *sum, int win_log2) {
  int64_t total = 0;
  for (int s = 0; s < 32; s++) total += sum->mag[s];
  total >>= win_log2 + 6;
  return total > 127 ? 127 : (int)total;
}

// Expected update of one period, returns the saturated slices
static uint32_t cal_update(cal_state_t *st, const cal_sums_t *sum, uint32_t ctrl, int count,
                           uint32_t manual) {
  uint32_t sat = 0;
  for (int s = 0; s < 32; s++)
    if (sum->hits[s] > count) sat |= 1u << s;
  int offset_step = 1 << (ctrl >> 16 & 7), gain_step = 1 << (ctrl >> 20 & 7);
  int trim_step = 1 << (ctrl >> 24 & 7);
  int gain_on[32], trim_on[32], gain_next[32], trim_next[32];
  int gains = 0, trims = 0;
  int64_t mag_total = 0, skew_total = 0, gain_common = 0, trim_common = 0;

  for (int s = 0; s < 32; s++) {
    int free_slice = !(sat >> s & 1) && !(manual >> s & 1);
    int neighbours = !(sat >> ((s + 31) & 31) & 1) && !(sat >> ((s + 1) & 31) & 1);
    gain_on[s] = free_slice && (ctrl & DM_CAL_CTRL_GAIN_EN);
    trim_on[s] = free_slice && neighbours && (ctrl & DM_CAL_CTRL_SKEW_EN);
    if (free_slice && (ctrl & DM_CAL_CTRL_OFFSET_EN))
      st->offset[s] = cal_clamp(st->offset[s] - cal_sign(sum->error[s]) * offset_step, -2048, 2032);
    gains += gain_on[s];
    trims += trim_on[s];
    mag_total += gain_on[s] ? sum->mag[s] : 0;
    skew_total += trim_on[s] ? sum->skew[s] : 0;
  }
  for (int s = 0; s < 32; s++) {
    gain_next[s] = st->gain[s] - cal_sign(gains * sum->mag[s] - mag_total) * gain_step;
    trim_next[s] = st->trim[s] - cal_sign(trims * sum->skew[s] - skew_total) * trim_step;
    if (gain_on[s]) gain_common += gain_next[s] - 8192;
    if (trim_on[s]) trim_common += trim_next[s];
  }
  int64_t gain_shift = gains ? (gain_common * (int64_t)floor(4096.0 / gains + 0.5) + 2048) >> 12 : 0;
  int64_t trim_shift = trims ? (trim_common * (int64_t)floor(4096.0 / trims + 0.5) + 2048) >> 12 : 0;
  for (int s = 0; s < 32; s++) {
    if (gain_on[s]) st->gain[s] = cal_clamp(gain_next[s] - (int)gain_shift, 0, 16368);
    if (trim_on[s]) st->trim[s] = cal_clamp(trim_next[s] - (int)trim_shift, -512, 496);
  }
  return sat;
}

static int cal_ports_match(const dm_bt_t *m, const cal_state_t *st) {
  int bad = 0;
  for (int s = 0; s < 32; s++)
    bad |= dm_bt_cal_offset(m, s) != cal_port(st->offset[s]) ||
           dm_bt_cal_gain(m, s) != cal_port(st->gain[s]) ||
           dm_bt_cal_trim(m, s) != cal_port(st->trim[s]);
  return !bad;
}

static void test_cal_update(void) {
  rig_t r;
  rig_open(&r, 32);
  dm_bt_set_options(r.m, UNITS);
  const int win = 4, length = 16, period = 16 + CAL_PROCESS, count = 3, hit_level = 110;
  const uint32_t manual_word = DM_CAL_SLICE_MANUAL | 520u << 16 | 3u << 8 | 6u;
  const uint32_t ctrl = DM_CAL_CTRL_ENABLE | CAL_ALL_EN | CAL_WIN(win) | CAL_STEPS(4, 5, 4);

  // one-vector LOS windows, so LOS releases a few cycles after rst_n
  cal_cycle(&r, 1, DM_LOS_TIME, 1u << 16 | 1u << 8);
  cal_cycle(&r, 1, DM_CAL_SAT, (uint32_t)count << 16 | (uint32_t)hit_level);
  cal_cycle(&r, 1, DM_CAL_SLICE(12), manual_word);
  cal_cycle(&r, 1, DM_CAL_CTRL, ctrl);
  r.rst_n = 0;
  cal_cycle(&r, 0, 0, 0);
  r.rst_n = 1;
  int64_t start = dm_bt_cycle(r.m) + 1;
  CHECK(dm_bt_cal_period(r.m) == 0, "period restarts after rst_n");

  cal_state_t st;
  for (int s = 0; s < 32; s++) cal_load(&st, s, DM_CAL_SLICE_RESET);
  CHECK(cal_ports_match(r.m, &st), "ports reset by rst_n");
  int los = cal_run(&r, start, start);
  cal_load(&st, 12, manual_word);
  CHECK(cal_ports_match(r.m, &st), "manual slice loaded in the first cycle");

  // first period: LOS from rst_n, status and level taken, no update
  cal_sums_t sum;
  los |= cal_run(&r, start, start + length - 1);
  CHECK(los, "LOS in the first accumulation");
  cal_sums(r.m, start, length, start + 6, 0, hit_level, &sum);
  cal_run(&r, 0, start + period - 2);
  CHECK(dm_bt_cal_level(r.m) == 0 && dm_bt_cal_saturated(r.m, 7) == 0, "status before the edge");
  cal_run(&r, 0, start + period - 1);
  int level = cal_level(&sum, win);
  CHECK(dm_bt_cal_updates(r.m) == 0, "no update after LOS");
  CHECK(dm_bt_cal_level(r.m) == level && level > 0, "level %d, expected %d",
        dm_bt_cal_level(r.m), level);
  CHECK(dm_bt_cal_saturated(r.m, 7) && !dm_bt_cal_saturated(r.m, 6), "slice 7 saturated");
  CHECK(cal_ports_match(r.m, &st), "ports unchanged");

  // ingress of the manual slice comes from the calibration while enabled
  int64_t v = start + 20;
  int8_t c[DM_BT_LANES_MAX];
  dm_bt_vector_ingress(r.m, v, c);
  CHECK(c[12] == dm_bt_correct(cal_fed[v & 255][12], 6, 520) && c[11] == cal_fed[v & 255][11],
        "manual slice corrected by its CAL_SLICE values");

  // second period: an update without DECIDED, then DECIDED for the third
  start += period;
  los = cal_run(&r, start, start + length - 1);
  CHECK(!los, "no LOS in the second accumulation");
  cal_sums(r.m, start, length, 0, 0, hit_level, &sum);
  cal_run(&r, 0, start + 20);
  cal_cycle(&r, 1, DM_CAL_CTRL, ctrl | DM_CAL_CTRL_DECIDED);
  cal_run(&r, 0, start + period - 2);
  CHECK(cal_ports_match(r.m, &st), "ports hold until the update edge");
  cal_state_t before = st;
  uint32_t sat = cal_update(&st, &sum, ctrl, count, 1u << 12);
  level = cal_level(&sum, win);
  cal_run(&r, 0, start + period - 1);
  CHECK(dm_bt_cal_updates(r.m) == 1, "one update");
  CHECK(cal_ports_match(r.m, &st), "ports after the update");
  CHECK(sat == 1u << 7 && dm_bt_cal_saturated(r.m, 7), "saturation 0x%08x", sat);
  CHECK(st.trim[6] == before.trim[6] && st.trim[8] == before.trim[8] &&
        st.offset[7] == before.offset[7] && st.gain[7] == before.gain[7],
        "saturated slice and the trims of its neighbours hold");
  int moved = 0;
  for (int s = 0; s < 32; s++) moved += st.offset[s] != before.offset[s];
  CHECK(moved > 20, "offsets moved on %d slices", moved);

  // the corrections apply to vector c + 2 for an update at the edge ending c
  int64_t edge = start + period - 1;
  int8_t trim_old = (int8_t)dm_bt_skew_trim(r.m, 0);
  cal_run(&r, 0, edge + 1);
  CHECK(dm_bt_skew_trim(r.m, 0) == trim_old, "skew_trim one cycle after the edge");
  cal_run(&r, 0, edge + 2);
  int trims_ok = 1;
  for (int s = 0; s < 32; s++) trims_ok &= dm_bt_skew_trim(r.m, s) == cal_port(st.trim[s]);
  CHECK(trims_ok, "skew_trim from the calibration in cycle c + 2");
  cal_run(&r, 0, edge + 4);
  int new_ok = 1, old_ok = 1;
  int8_t next[DM_BT_LANES_MAX];
  dm_bt_vector_ingress(r.m, edge + 1, c);
  dm_bt_vector_ingress(r.m, edge + 2, next);
  for (int s = 0; s < 32; s++) {
    old_ok &= c[s] == dm_bt_correct(cal_fed[(edge + 1) & 255][s], cal_port(before.offset[s]),
                                    cal_port(before.gain[s]));
    new_ok &= next[s] == dm_bt_correct(cal_fed[(edge + 2) & 255][s], cal_port(st.offset[s]),
                                       cal_port(st.gain[s]));
  }
  CHECK(old_ok, "vector c + 1 with the old corrections");
  CHECK(new_ok, "vector c + 2 with the new corrections");

  // third period: decided errors against the level of the second
  start += period;
  cal_run(&r, 0, start + length - 1);
  CHECK(dm_bt_cal_level(r.m) == level, "level from the second period");
  cal_sums(r.m, start, length, 0, level, hit_level, &sum);
  cal_update(&st, &sum, ctrl | DM_CAL_CTRL_DECIDED, count, 1u << 12);
  cal_run(&r, 0, start + period - 1);
  CHECK(dm_bt_cal_updates(r.m) == 2, "two updates");
  CHECK(cal_ports_match(r.m, &st), "ports after the decided update");

  // status registers through the tolerant read
  uint32_t seen = rig_read(&r, NULL, DM_CAL_VALUE(4), NULL);
  uint32_t expect = (uint32_t)(cal_port(st.offset[4]) & 0xFF) |
                    (uint32_t)(cal_port(st.trim[4]) & 0xFF) << 8 | (uint32_t)cal_port(st.gain[4]) << 16;
  CHECK(seen == expect && dm_bt_read_ok(r.m, DM_CAL_VALUE(4), seen), "CAL_VALUE 0x%08x", seen);
  CHECK(rig_read(&r, NULL, DM_CAL_SATURATED, NULL) == 1u << 7, "CAL_SATURATED");
  CHECK(rig_read(&r, NULL, DM_CAL_UPDATES, NULL) == 2, "CAL_UPDATES");
  dm_bt_free(r.m);
}

// Rows of the requests that meet, one period after LOS has released
static void cal_settle(rig_t *r, uint32_t ctrl, int64_t *start) {
  dm_bt_set_options(r->m, UNITS);
  cal_cycle(r, 1, DM_LOS_TIME, 1u << 16 | 1u << 8);
  cal_cycle(r, 1, DM_CAL_SAT, 200u << 16 | 110u);
  cal_cycle(r, 1, DM_CAL_CTRL, ctrl);
  r->rst_n = 0;
  cal_cycle(r, 0, 0, 0);
  r->rst_n = 1;
  *start = dm_bt_cycle(r->m) + 1 + 16 + CAL_PROCESS;
  cal_run(r, 0, *start - 1);
}

static void test_cal_meet(void) {
  rig_t r;
  int64_t start;
  const int period = 16 + CAL_PROCESS;
  const uint32_t ctrl = DM_CAL_CTRL_ENABLE | CAL_ALL_EN | CAL_WIN(4) | CAL_STEPS(4, 4, 4);

  // MANUAL set in processing loads at the update edge, over the update
  rig_open(&r, 32);
  cal_settle(&r, ctrl, &start);
  cal_run(&r, 0, start + 30);
  cal_cycle(&r, 1, DM_CAL_SLICE(3), DM_CAL_SLICE_MANUAL | 600u << 16 | 20u);
  int offset = dm_bt_cal_offset(r.m, 3);
  cal_run(&r, 0, start + period - 2);
  CHECK(dm_bt_cal_offset(r.m, 3) == offset, "manual waits for the update edge");
  cal_run(&r, 0, start + period - 1);
  CHECK(dm_bt_cal_offset(r.m, 3) == 20 && dm_bt_cal_gain(r.m, 3) == 600 &&
        dm_bt_cal_trim(r.m, 3) == 0, "manual loads at the update edge");
  CHECK(dm_bt_cal_updates(r.m) == 1, "the others updated");
  cal_run(&r, 0, start + 2 * period - 1);
  CHECK(dm_bt_cal_offset(r.m, 3) == 20 && dm_bt_cal_gain(r.m, 3) == 600, "manual slice holds");

  // ENABLE cleared in processing: the update is counted, the load wins, and
  // the ingress returns to INGRESS_SLICE at vector t + 2
  start += 2 * period;
  cal_run(&r, 0, start + 40);
  int64_t write = dm_bt_cycle(r.m) + 1;
  cal_cycle(&r, 1, DM_CAL_CTRL, ctrl & ~DM_CAL_CTRL_ENABLE);
  cal_run(&r, 0, write + 3);
  int8_t c[DM_BT_LANES_MAX];
  dm_bt_vector_ingress(r.m, write + 1, c);
  CHECK(c[3] == dm_bt_correct(cal_fed[(write + 1) & 255][3], 20, 600), "vector t + 1 calibrated");
  dm_bt_vector_ingress(r.m, write + 2, c);
  CHECK(c[3] == cal_fed[(write + 2) & 255][3] && c[9] == cal_fed[(write + 2) & 255][9],
        "vector t + 2 from INGRESS_SLICE");
  cal_run(&r, 0, start + period - 1);
  CHECK(dm_bt_cal_updates(r.m) == 3, "update made with the ENABLE taken at t = N");
  int loaded = 1;
  for (int s = 0; s < 32; s++)
    loaded &= dm_bt_cal_gain(r.m, s) == (s == 3 ? 600 : 512) && dm_bt_cal_trim(r.m, s) == 0;
  CHECK(loaded, "every slice loads CAL_SLICE");
  dm_bt_free(r.m);

  // rst_n in processing drops the update and resets the corrections
  rig_open(&r, 32);
  cal_settle(&r, ctrl, &start);
  cal_run(&r, 0, start + period - 1);
  CHECK(dm_bt_cal_updates(r.m) == 1, "first update");
  cal_run(&r, 0, start + period + 16 + 30);
  int moved = 0;
  for (int s = 0; s < 32; s++)
    moved |= dm_bt_cal_offset(r.m, s) != 0 || dm_bt_cal_gain(r.m, s) != 512 ||
             dm_bt_cal_trim(r.m, s) != 0;
  CHECK(moved, "corrections moved before the reset");
  r.rst_n = 0;
  cal_cycle(&r, 0, 0, 0);
  r.rst_n = 1;
  int cleared = 1;
  for (int s = 0; s < 32; s++)
    cleared &= dm_bt_cal_offset(r.m, s) == 0 && dm_bt_cal_gain(r.m, s) == 512 &&
               dm_bt_cal_trim(r.m, s) == 0;
  CHECK(cleared, "corrections reset by rst_n");
  CHECK(dm_bt_cal_updates(r.m) == 0 && dm_bt_cal_level(r.m) == 0 && dm_bt_cal_period(r.m) == 0,
        "status cleared and the period restarted");

  // WIN_LOG2 written during a period applies from the next, FREEZE stops
  // the update while the level is still taken
  int64_t zero = dm_bt_cycle(r.m) + 1;
  cal_run(&r, 0, zero + 3);
  cal_cycle(&r, 1, DM_CAL_CTRL, (ctrl & ~DM_CAL_CTRL_WIN_LOG2_MASK) | CAL_WIN(5) | DM_CAL_CTRL_FREEZE);
  int lengths[3] = {0, 0, 0}, found = 0;
  for (int i = 0; i < 400 && found < 3; i++) {
    cal_cycle(&r, 0, 0, 0);
    if (dm_bt_cal_period(r.m) != 0) continue;
    lengths[found++] = (int)(dm_bt_cycle(r.m) + 1 - zero);
    zero = dm_bt_cycle(r.m) + 1;
  }
  CHECK(lengths[0] == period && lengths[1] == 32 + CAL_PROCESS && lengths[2] == 32 + CAL_PROCESS,
        "periods of %d, %d and %d cycles", lengths[0], lengths[1], lengths[2]);
  CHECK(dm_bt_cal_updates(r.m) == 0 && dm_bt_cal_level(r.m) > 0, "frozen, level taken");
  dm_bt_free(r.m);
}

// Closed loop through the short channel from random slice mismatches. The
// residuals against the channel's own mismatches must meet the limits of the
// calibration datasheet: 1 LSB of offset, 1 % of gain and 4/1024 UI of skew.
static void test_cal_channel(void) {
  const int lanes = 32;
  const int64_t cycles = 292000;
  dm_chan_t *chan = dm_chan_create(DM_CHAN_SHORT, 5, lanes);
  dm_bt_t *m = dm_bt_create(lanes);
  dm_bt_set_options(m, DM_BT_OPT_TICAL);
  double offset[32], gain[32], skew[32];
  for (int s = 0; s < 32; s++) {
    offset[s] = ((int)(rng() % 601) - 300) / 100.0;
    gain[s] = 1.0 + ((int)(rng() % 801) - 400) / 10000.0;
    skew[s] = ((int)(rng() % 401) - 200) / 10000.0;
    dm_chan_set_slice_offset(chan, s, offset[s]);
    dm_chan_set_slice_gain(chan, s, gain[s]);
    dm_chan_set_slice_skew(chan, s, skew[s]);
  }

  // steps of one port LSB, then 1/8 LSB for the last two thirds
  uint32_t ctrl = DM_CAL_CTRL_ENABLE | CAL_ALL_EN | DM_CAL_CTRL_DECIDED | CAL_WIN(12);
  uint32_t prdata, mask;
  int err, known, trim[32];
  int8_t sample[DM_BT_LANES_MAX];
  for (int64_t c = 0; c < cycles; c++) {
    dm_bt_begin(m, 1, 1);
    if (c == 1)
      dm_bt_apb(m, 1, DM_CAL_CTRL, ctrl | CAL_STEPS(4, 4, 4), 0xF, &prdata, &mask, &err, &known);
    if (c == cycles / 3)
      dm_bt_apb(m, 1, DM_CAL_CTRL, ctrl | CAL_STEPS(1, 1, 1), 0xF, &prdata, &mask, &err, &known);
    for (int s = 0; s < 32; s++) trim[s] = dm_bt_skew_trim(m, s);
    dm_chan_step(chan, dm_bt_pi_code(m), trim, sample);
    dm_bt_sample(m, sample);
    dm_bt_end(m, 1);
  }

  double gain_mean = 0, skew_mean = 0, worst_offset = 0, worst_gain = 0, worst_skew = 0;
  double net_gain[32], net_skew[32];
  for (int s = 0; s < 32; s++) {
    net_gain[s] = gain[s] * dm_bt_cal_gain(m, s) / 512.0;
    net_skew[s] = 1024.0 * skew[s] + dm_bt_cal_trim(m, s);
    gain_mean += net_gain[s] / 32;
    skew_mean += net_skew[s] / 32;
  }
  for (int s = 0; s < 32; s++) {
    double residual = (offset[s] + dm_bt_cal_offset(m, s) / 2.0) * dm_bt_cal_gain(m, s) / 512.0;
    worst_offset = fmax(worst_offset, fabs(residual));
    worst_gain = fmax(worst_gain, fabs(net_gain[s] / gain_mean - 1.0));
    worst_skew = fmax(worst_skew, fabs(net_skew[s] - skew_mean));
  }
  printf("INFO    calibration residuals: offset %.2f LSB, gain %.2f %%, skew %.1f/1024 UI\n",
         worst_offset, 100.0 * worst_gain, worst_skew);
  CHECK(worst_offset <= 1.0 && worst_gain <= 0.01 && worst_skew <= 4.0, "residuals within limits");
  // LOS holds from the start into the first period, which makes no update
  CHECK(dm_bt_cal_updates(m) == (uint32_t)(cycles / (4096 + CAL_PROCESS) - 1), "an update every period");
  dm_bt_free(m);
  dm_chan_free(chan);
}

// -----------------------------------------------------------------------------
// Monitor kernels
// -----------------------------------------------------------------------------
static void test_mon_kernels(void) {
  CHECK(dm_bt_mon_db(1, 1) == 0 && dm_bt_mon_db(10, 1) == 2560 && dm_bt_mon_db(1, 10) == -2560,
        "dB of 1, 10 and 0.1");
  CHECK(dm_bt_mon_db(0, 5) == -32768 && dm_bt_mon_db(5, 0) == 32767 && dm_bt_mon_db(0, 0) == 32767,
        "empty powers");
  CHECK(dm_bt_mon_db(1ull << 47, 1) == 32767 && dm_bt_mon_db(1, 1ull << 47) == -32768, "saturation");
  CHECK(dm_bt_mon_db_ok(1000, 10, 5118) && dm_bt_mon_db_ok(1000, 10, 5122), "within 0.01 dB");
  CHECK(!dm_bt_mon_db_ok(1000, 10, 5117) && !dm_bt_mon_db_ok(1000, 10, 5123), "outside 0.01 dB");
  CHECK(dm_bt_mon_db_ok(1ull << 47, 1, 32767) && !dm_bt_mon_db_ok(0, 3, -32767), "fixed values");

  CHECK(dm_bt_mon_target(64, 0, 3, 0) == 192 && dm_bt_mon_target(60, 128, 0, 3) == -90, "targets");
  CHECK(dm_bt_mon_target(61, 100, 2, 0) == -10, "-10.48 rounds to -10");
  CHECK(dm_bt_mon_target(1, 128, 2, 2) == 2 && dm_bt_mon_target(1, 128, 1, 1) == -1,
        "ties toward plus infinity");

  CHECK(dm_bt_mon_bin(-512, -512, 2) == 0 && dm_bt_mon_bin(-100, -256, 2) == 39, "bins");
  CHECK(dm_bt_mon_bin(-257, -256, 0) == 0 && dm_bt_mon_bin(-3, 0, 2) == 0, "below BASE");
  CHECK(dm_bt_mon_bin(511, -512, 2) == 255 && dm_bt_mon_bin(511, -512, 1) == 255, "above range");
  CHECK(dm_bt_mon_bin(5, 0, 1) == 2 && dm_bt_mon_bin(-1, -4, 1) == 1, "floor of the quotient");
}

// -----------------------------------------------------------------------------
// Monitor in the lane
// -----------------------------------------------------------------------------
// Level 32 a - 48 plus an offset n per sample, so the identity FFE gives
// y = 64 lev(a) + 4 n and the slicer decides right while |n| < 16. Above 48
// the samples are n / 2 alone, which makes the MLSE merge checks fail now
// and then.
static int8_t mon_fed[256][DM_BT_LANES_MAX];
static uint8_t mon_sent[256][DM_BT_LANES_MAX];

static int8_t *mon_fill(const rig_t *r, int noise) {
  int64_t v = dm_bt_cycle(r->m) + 1;
  for (int p = 0; p < r->lanes; p++) {
    int a = (int)(rng() & 3);
    int n = noise > 0 ? (int)(rng() % (uint32_t)(2 * noise + 1)) - noise : 0;
    mon_sent[v & 255][p] = (uint8_t)a;
    mon_fed[v & 255][p] = noise < 0 ? 0 : (int8_t)(32 * a - 48 + n);
    if (noise > 48) mon_fed[v & 255][p] = (int8_t)(n / 2);
  }
  return mon_fed[v & 255];
}

static uint32_t mon_cycle(rig_t *r, int noise, int write, uint32_t addr, uint32_t wdata) {
  uint32_t value = 0;
  int8_t *s = mon_fill(r, noise);
  rig_cycle(r, s, write, addr ? 1 : -1, addr, wdata, &value);
  return value;
}

typedef struct {
  uint64_t expect[DM_BT_MON_COUNTERS];
  uint64_t snap[DM_BT_MON_COUNTERS];
  uint64_t pending[256][DM_BT_MON_COUNTERS];
  uint8_t  early_sym[256][DM_BT_LANES_MAX];
  int      los_prev;
  uint32_t merges_prev;
  int64_t  clear_cycle;
  int64_t  snap_cycle;
  int      mismatches;
} mon_track_t;

static mon_track_t track;

// Expected counters of the cycle after the one just ended, from the taps,
// LOS and MLSE_MERGES of the model
static void mon_track(const rig_t *r, mon_track_t *k) {
  const dm_bt_t *m = r->m;
  int64_t c = dm_bt_cycle(m), v;
  uint8_t sym[DM_BT_LANES_MAX], rel[DM_BT_LANES_MAX];
  int mlse;

  if (dm_bt_early_tap(m, &v, NULL, sym, NULL)) memcpy(k->early_sym[v & 255], sym, (size_t)r->lanes);
  if (dm_bt_late_tap(m, &v, NULL, sym, rel, &mlse)) {
    uint64_t *add = k->pending[(c + 4) & 255];
    add[DM_BT_MON_VECTORS]++;
    for (int p = 0; p < r->lanes; p++) add[DM_BT_MON_LOW_REL] += !rel[p];
    if (mlse) {
      add[DM_BT_MON_MLSE_VECTORS]++;
      for (int p = 0; p < r->lanes; p++) add[DM_BT_MON_DISAGREE] += sym[p] != k->early_sym[v & 255][p];
    }
  }
  int los = dm_bt_los(m);
  if (los && !k->los_prev) k->pending[(c + 2) & 255][DM_BT_MON_LOS_EVENTS]++;
  k->los_prev = los;
  uint32_t merges = dm_bt_mlse_merges(m);
  k->pending[(c + 2) & 255][DM_BT_MON_MERGES] += merges - k->merges_prev;
  k->merges_prev = merges;

  if (k->snap_cycle == c) memcpy(k->snap, k->expect, sizeof(k->snap));
  uint64_t *due = k->pending[(c + 1) & 255];
  for (int i = 0; i < DM_BT_MON_COUNTERS; i++) {
    k->expect[i] = k->clear_cycle == c ? 0 : k->expect[i] + due[i];
    due[i] = 0;
    if (dm_bt_mon_counter(m, i) != k->expect[i]) {
      if (!k->mismatches)
        printf("INFO    counter %d is %u in cycle %lld, expected %llu\n", i, dm_bt_mon_counter(m, i),
               (long long)c + 1, (unsigned long long)k->expect[i]);
      k->mismatches++;
    }
  }
}

static void test_mon_counters(void) {
  rig_t r;
  rig_open(&r, 32);
  dm_bt_set_options(r.m, UNITS);
  mon_track_t *k = &track;
  memset(k, 0, sizeof(*k));
  k->los_prev = 1;
  k->clear_cycle = k->snap_cycle = -1;

  for (int64_t c = 0; c < 700; c++) {
    int noise = c >= 400 && c < 406 ? -1 : c >= 100 && c < 300 ? 50 : 20;
    if (c == 0) mon_cycle(&r, noise, 1, DM_LOS_TIME, 1u << 16 | 1u << 8);
    else if (c == 1) mon_cycle(&r, noise, 1, DM_MLSE_CTRL, DM_MLSE_CTRL_ENABLE);
    else if (c == 2) mon_cycle(&r, noise, 1, DM_DP_CTRL, DM_DP_CTRL_PATH_MLSE);
    else if (c == 3) mon_cycle(&r, noise, 1, DM_UPDATE, DM_UPDATE_APPLY);
    else if (c == 4) mon_cycle(&r, noise, 1, DM_LEVEL_INIT, 64u | 180u << DM_LEVEL_INIT_ALPHA_LSB);
    else if (c == 5) mon_cycle(&r, noise, 1, DM_LEVEL_CMD, DM_LEVEL_CMD_INIT);
    else if (c == 300) mon_cycle(&r, noise, 1, DM_MLSE_CTRL, 0);
    else if (c == 500) {
      k->snap_cycle = k->clear_cycle = c;
      mon_cycle(&r, noise, 1, DM_MON_CMD, DM_MON_CMD_SNAPSHOT | DM_MON_CMD_CLEAR);
    } else {
      mon_cycle(&r, noise, 0, 0, 0);
    }
    mon_track(&r, k);
  }
  CHECK(!k->mismatches, "%d counter mismatches", k->mismatches);
  CHECK(k->snap[DM_BT_MON_VECTORS] > 400 && k->snap[DM_BT_MON_LOW_REL] > 0, "vectors and flags");
  CHECK(k->snap[DM_BT_MON_MLSE_VECTORS] > 100 && k->snap[DM_BT_MON_DISAGREE] > 0,
        "MLSE vectors %llu, disagreements %llu", (unsigned long long)k->snap[DM_BT_MON_MLSE_VECTORS],
        (unsigned long long)k->snap[DM_BT_MON_DISAGREE]);
  CHECK(k->snap[DM_BT_MON_LOS_EVENTS] == 1, "one LOS event, %llu",
        (unsigned long long)k->snap[DM_BT_MON_LOS_EVENTS]);
  CHECK(k->snap[DM_BT_MON_MERGES] > 0, "merge events");

  // readable registers take the snapshot and change only with the next one
  static const uint32_t counter_addr[DM_BT_MON_COUNTERS] = {
      DM_MON_VECTORS, DM_MON_LOW_REL, DM_MON_MLSE_VECTORS, DM_MON_DISAGREE,
      DM_MON_MERGES,  DM_MON_RELOCKS, DM_MON_LOS_EVENTS};
  for (int i = 0; i < DM_BT_MON_COUNTERS; i++) {
    uint32_t addr = counter_addr[i];
    uint32_t seen = mon_cycle(&r, 20, 0, addr, 0);
    CHECK(seen == k->snap[i] && dm_bt_read_ok(r.m, addr, seen), "MON counter %d reads %u", i, seen);
    CHECK(dm_bt_mon_snapshot(r.m, i) == k->snap[i], "snapshot %d", i);
  }
  CHECK(dm_bt_read_ok(r.m, DM_MON_MERGES, (uint32_t)k->snap[DM_BT_MON_MERGES]), "merges read");

  // reserved words between the counter runs
  for (uint32_t addr = 0xA50u; addr <= 0xA54u; addr += 4u) {
    uint32_t seen = 1;
    int err = rig_cycle(&r, mon_fill(&r, 20), 0, 1, addr, 0, &seen);
    CHECK(err && seen == 0, "read of reserved 0x%03X: error %d, data %u", addr, err, seen);
    err = rig_cycle(&r, mon_fill(&r, 20), 1, 1, addr, 0xFFFFFFFFu, NULL);
    CHECK(err, "write of reserved 0x%03X completes with PSLVERR", addr);
  }
  dm_bt_free(r.m);
}

static void test_mon_snr(void) {
  rig_t r;
  uint32_t prdata, mask;
  int err, known;
  rig_open(&r, 32);
  dm_bt_set_options(r.m, UNITS);
  mon_cycle(&r, 6, 1, DM_SNR_CFG, 4);
  CHECK(dm_bt_target_scale(r.m) == 64 && dm_bt_target_alpha(r.m) == 0, "target L 64, alpha 0");

  // first window: vectors 0 to 15 at positions 1 to 16, on the late tap in
  // cycles 60 to 75, the result from cycle 88
  while (dm_bt_cycle(r.m) < 86) mon_cycle(&r, 6, 0, 0, 0);
  CHECK(dm_bt_mon_snr_windows(r.m) == 0, "no window before cycle 88");
  mon_cycle(&r, 6, 0, 0, 0);
  uint64_t signal = 0, error = 0;
  for (int v = 0; v < 16; v++) {
    int p = v + 1;
    int t = 64 * (2 * mon_sent[v][p] - 3);
    int y = 4 * mon_fed[v][p];
    signal += (uint64_t)(t * t);
    error += (uint64_t)((y - t) * (y - t));
  }
  CHECK(dm_bt_mon_snr_windows(r.m) == 1, "first window in cycle 88");
  CHECK(dm_bt_mon_snr_signal(r.m) == signal && dm_bt_mon_snr_error(r.m) == error,
        "S %llu E %llu, expected %llu %llu", (unsigned long long)dm_bt_mon_snr_signal(r.m),
        (unsigned long long)dm_bt_mon_snr_error(r.m), (unsigned long long)signal,
        (unsigned long long)error);
  int db = dm_bt_mon_snr_db(r.m);
  CHECK(db == dm_bt_mon_db(signal, error) && dm_bt_mon_db_ok(signal, error, db), "dB %d", db);

  // SNR_CFG written within the second window applies from the third
  mon_cycle(&r, 6, 1, DM_SNR_CFG, 5);
  while (dm_bt_cycle(r.m) < 102) mon_cycle(&r, 6, 0, 0, 0);
  CHECK(dm_bt_mon_snr_windows(r.m) == 1, "second window not before cycle 104");
  mon_cycle(&r, 6, 0, 0, 0);
  CHECK(dm_bt_mon_snr_windows(r.m) == 2, "second window of 16 samples");
  while (dm_bt_cycle(r.m) < 134) mon_cycle(&r, 6, 0, 0, 0);
  CHECK(dm_bt_mon_snr_windows(r.m) == 2, "third window not before cycle 136");
  mon_cycle(&r, 6, 0, 0, 0);
  CHECK(dm_bt_mon_snr_windows(r.m) == 3, "third window of 32 samples");

  // the snapshot registers, with the dB value checked within its tolerance
  mon_cycle(&r, 6, 1, DM_MON_CMD, DM_MON_CMD_SNAPSHOT);
  signal = dm_bt_mon_snr_signal(r.m);
  error = dm_bt_mon_snr_error(r.m);
  db = dm_bt_mon_snr_db(r.m);
  CHECK(mon_cycle(&r, 6, 0, DM_SNR_SIGNAL_LO, 0) == (uint32_t)signal, "SNR_SIGNAL_LO");
  CHECK(mon_cycle(&r, 6, 0, DM_SNR_SIGNAL_HI, 0) == (uint32_t)(signal >> 32), "SNR_SIGNAL_HI");
  CHECK(mon_cycle(&r, 6, 0, DM_SNR_ERROR_LO, 0) == (uint32_t)error, "SNR_ERROR_LO");
  CHECK(mon_cycle(&r, 6, 0, DM_SNR_ERROR_HI, 0) == (uint32_t)(error >> 32), "SNR_ERROR_HI");
  dm_bt_begin(r.m, 1, 1);
  dm_bt_apb(r.m, 0, DM_SNR_RESULT, 0, 0xF, &prdata, &mask, &err, &known);
  uint32_t windows = 3u << 16;
  CHECK(prdata == (windows | (uint32_t)(db & 0xFFFF)) && mask == 0xFFFF0000u && !err, "SNR_RESULT");
  CHECK(dm_bt_read_ok(r.m, DM_SNR_RESULT, windows | (uint32_t)((db + 2) & 0xFFFF)), "dB + 2 passes");
  CHECK(!dm_bt_read_ok(r.m, DM_SNR_RESULT, windows | (uint32_t)((db + 4) & 0xFFFF)), "dB + 4 fails");
  CHECK(!dm_bt_read_ok(r.m, DM_SNR_RESULT, (4u << 16) | (uint32_t)(db & 0xFFFF)), "windows exact");
  dm_bt_sample(r.m, NULL);
  dm_bt_end(r.m, 1);

  // rst_n clears the result set and the snapshot
  r.rst_n = 0;
  mon_cycle(&r, 6, 0, 0, 0);
  r.rst_n = 1;
  CHECK(mon_cycle(&r, 6, 0, DM_SNR_RESULT, 0) == 0 && dm_bt_mon_snr_windows(r.m) == 0,
        "cleared by rst_n");
  dm_bt_free(r.m);
}

static void test_mon_hist(void) {
  rig_t r;
  rig_open(&r, 32);
  dm_bt_set_options(r.m, UNITS);
  uint32_t bins[256];
  memset(bins, 0, sizeof(bins));

  // BASE -256, bins of 4, 64 samples at positions 3, 11 and 19
  mon_cycle(&r, 20, 1, DM_HIST_CFG, 0x300u | 2u << 12 | 6u << 16);
  mon_cycle(&r, 20, 1, DM_HIST_POS, 3u | 20u << 8 | 8u << 16);
  while (dm_bt_cycle(r.m) < 19) mon_cycle(&r, 20, 0, 0, 0);
  int64_t start = dm_bt_cycle(r.m) + 1;
  mon_cycle(&r, 20, 1, DM_MON_CMD, DM_MON_CMD_HIST_START);
  CHECK(dm_bt_mon_hist_state(r.m) == DM_HIST_CLEAR, "clear after HIST_START");

  int taken = 0, position = 3, states_ok = 1;
  int64_t last = -1;
  while (dm_bt_cycle(r.m) < start + 400) {
    int64_t c = dm_bt_cycle(r.m) + 1;
    uint32_t value = 0;
    if (c == start + 140) value = mon_cycle(&r, 20, 0, DM_HIST_DATA, 0);
    else mon_cycle(&r, 20, 0, 0, 0);
    if (c == start + 140) CHECK(value == 0, "HIST_DATA reads 0 outside DONE");

    int16_t y[DM_BT_LANES_MAX];
    int64_t v;
    if (c >= start + 129 && taken < 64 && dm_bt_early_tap(r.m, &v, y, NULL, NULL)) {
      int bin = (y[position] + 256) >> 2;
      bins[bin < 0 ? 0 : bin > 255 ? 255 : bin]++;
      position = position + 8 > 20 ? 3 : position + 8;
      if (++taken == 64) last = c;
    }
    int expect = c + 1 <= start + 128 ? DM_HIST_CLEAR
               : last < 0 ? DM_HIST_COLLECT
               : c + 1 <= last + 4 ? DM_HIST_FLUSH : DM_HIST_DONE;
    states_ok &= dm_bt_mon_hist_state(r.m) == expect;
  }
  CHECK(states_ok && last > 0, "histogram states, last sample in cycle %lld", (long long)last);
  CHECK(mon_cycle(&r, 20, 0, DM_HIST_STATUS, 0) == DM_HIST_DONE, "HIST_STATUS DONE");
  CHECK(mon_cycle(&r, 20, 0, DM_HIST_INDEX, 0) == 1, "the read outside DONE advanced HIST_INDEX");

  // every bin with one index write and 256 reads
  mon_cycle(&r, 20, 1, DM_HIST_INDEX, 0);
  int bins_ok = 1;
  uint32_t total = 0;
  for (int b = 0; b < 256; b++) {
    uint32_t value = mon_cycle(&r, 20, 0, DM_HIST_DATA, 0);
    bins_ok &= value == bins[b] && dm_bt_read_ok(r.m, DM_HIST_DATA, value);
    total += value;
  }
  CHECK(bins_ok && total == 64, "histogram bins, %u samples", total);
  CHECK(mon_cycle(&r, 20, 0, DM_HIST_INDEX, 0) == 0, "HIST_INDEX wraps to 0");

  // a new start during a collection starts over with the settings of its
  // own cycle, and FIRST and LAST above the width act as LANE_WIDTH - 1
  mon_cycle(&r, 20, 1, DM_HIST_CFG, 0x200u | 0u << 12 | 10u << 16);
  mon_cycle(&r, 20, 1, DM_MON_CMD, DM_MON_CMD_HIST_START);
  start = dm_bt_cycle(r.m);
  while (dm_bt_cycle(r.m) < start + 140) mon_cycle(&r, 20, 0, 0, 0);
  mon_cycle(&r, 20, 1, DM_HIST_POS, 40u | 200u << 8 | 1u << 16);
  mon_cycle(&r, 20, 1, DM_HIST_CFG, 0x200u | 0u << 12 | 3u << 16);
  CHECK(dm_bt_mon_hist_state(r.m) == DM_HIST_COLLECT, "collecting");
  start = dm_bt_cycle(r.m) + 1;
  mon_cycle(&r, 20, 1, DM_MON_CMD, DM_MON_CMD_HIST_START);
  CHECK(dm_bt_mon_hist_state(r.m) == DM_HIST_CLEAR, "HIST_START during a collection");
  memset(bins, 0, sizeof(bins));
  taken = 0;
  while (dm_bt_cycle(r.m) < start + 160) {
    int16_t y[DM_BT_LANES_MAX];
    int64_t v;
    mon_cycle(&r, 20, 0, 0, 0);
    if (dm_bt_cycle(r.m) >= start + 129 && taken < 8 && dm_bt_early_tap(r.m, &v, y, NULL, NULL)) {
      int bin = y[31] + 512;
      bins[bin > 255 ? 255 : bin]++;
      taken++;
    }
  }
  CHECK(dm_bt_mon_hist_state(r.m) == DM_HIST_DONE, "second collection done");
  int same = 1;
  for (int b = 0; b < 256; b++) same &= dm_bt_mon_hist(r.m, b) == bins[b];
  CHECK(same, "position 31 only");

  // rst_n returns to IDLE
  mon_cycle(&r, 20, 1, DM_HIST_INDEX, 9);
  r.rst_n = 0;
  mon_cycle(&r, 20, 0, 0, 0);
  r.rst_n = 1;
  CHECK(dm_bt_mon_hist_state(r.m) == DM_HIST_IDLE, "IDLE after rst_n");
  CHECK(mon_cycle(&r, 20, 0, DM_HIST_INDEX, 0) == 0, "HIST_INDEX 0 after rst_n");
  dm_bt_free(r.m);
}

// -----------------------------------------------------------------------------
// Eight-state build
// -----------------------------------------------------------------------------
// Target with beta, worked from the definition with floor division so that
// the reference does not share the model's shifts
static int64_t floor_div(int64_t z, int64_t d) {
  int64_t q = z / d;
  return (z % d != 0 && (z < 0) != (d < 0)) ? q - 1 : q;
}

static int ref_target(int scale, int alpha, int beta, int a, int a1, int a2) {
  int64_t level = 256 * level_value(a) + alpha * level_value(a1) + beta * level_value(a2);
  return (int)floor_div(scale * level + 128, 256);
}

static int ref_sign(int64_t value) { return value > 0 ? 1 : (value < 0 ? -1 : 0); }

static int64_t ref_clamp(int64_t value, int64_t lo, int64_t hi) {
  return value < lo ? lo : (value > hi ? hi : value);
}

// LEVEL_WIDE[64], the table of the eight-state build, mapped in both builds
#define LEVEL_WIDE(i)  (0xB00u + 4u * (unsigned)(i))

static void open_states(rig_t *r, int lanes, int states) {
  rig_open(r, lanes);
  dm_bt_set_states(r->m, states);
}

static void test_wide_arithmetic(void) {
  // INIT entries, index 16a + 4a' + a''
  CHECK(dm_bt_level_init_wide(100, 128, -64, 52) == 20800, "(100 * (768 - 128 + 192) + 2) >> 2");
  CHECK(dm_bt_level_init_wide(100, 128, -64, 0) == -24000, "(100 * (-768 - 384 + 192) + 2) >> 2");
  CHECK(dm_bt_level_init_wide(3, 1, -1, 0) == -576, "-575.5 rounds down to -576");
  CHECK(dm_bt_level_init_wide(3, 1, 1, 0) == -580, "(3 * -774 + 2) >> 2");
  CHECK(dm_bt_level_init_wide(511, 255, 127, 63) == 32767, "INIT saturates high");
  CHECK(dm_bt_level_init_wide(511, 255, 127, 0) == -32768, "INIT saturates low");
  int reset_ok = 1, four_ok = 1;
  for (int i = 0; i < 64; i++) {
    reset_ok &= dm_bt_level_init_wide(64, 0, 0, i) == 4096 * level_value(i >> 4);
    four_ok &= dm_bt_level_init_wide(90, 77, 0, i) == dm_bt_level_init_entry(90, 77, i >> 2);
  }
  CHECK(reset_ok, "presetn entries 4096 lev(i >> 4)");
  CHECK(four_ok, "beta 0 repeats the four-state entry of (a, a')");

  // target t = round(L (256 a + alpha a' + beta a'') / 256)
  CHECK(dm_bt_adapt_target_beta(100, 64, -32, 3, 0, 1) == 238, "60800 / 256 = 237.5 rounds up");
  CHECK(dm_bt_adapt_target_beta(1, 0, 128, 1, 0, 2) == 0, "-0.5 rounds up to 0");
  CHECK(dm_bt_adapt_target_beta(1, 0, -128, 1, 3, 0) == 1, "+0.5 rounds up to 1");
  CHECK(dm_bt_adapt_target_beta(64, 0, 0, 3, 2, 1) == 192, "t = 3L");
  CHECK(dm_bt_adapt_target_beta(511, 255, -128, 0, 0, 3) == -3827, "-1914 * 511 / 256");
  int same = 1;
  for (int i = 0; i < 200; i++) {
    int scale = (int)(rng() % 512), alpha = (int)(rng() % 256), beta = (int)(rng() % 256) - 128;
    int a = (int)(rng() & 3), a1 = (int)(rng() & 3), a2 = (int)(rng() & 3);
    same &= dm_bt_adapt_target_beta(scale, alpha, beta, a, a1, a2) ==
            ref_target(scale, alpha, beta, a, a1, a2);
    same &= dm_bt_adapt_target_beta(scale, alpha, 0, a, a1, a2) ==
            dm_bt_adapt_target(scale, alpha, a, a1);
  }
  CHECK(same, "target against floor division and against the four-state target");

  // late-tap detector on the 64-entry table T[i] = 5i - 160: d is 65, -105,
  // 90 and -20 from entries 45, 11, 50 and 28, the sum is 75 and 1.17
  // rounds to 1
  static const int16_t y[4] = {10, -30, 50, 20};
  static const uint8_t sym[4] = {2, 0, 3, 1};
  int16_t wide[64];
  for (int i = 0; i < 64; i++) wide[i] = (int16_t)(5 * i - 160);
  int carry[4] = {-5, 40, 3, 1};
  int64_t det = dm_bt_cdr_detect_wide(y, sym, 4, wide, 70, carry, -2);
  CHECK(det == 1 - 2, "wide late-tap detector %lld", (long long)det);
  CHECK(carry[0] == 20 && carry[1] == -20 && carry[2] == 1 && carry[3] == 3,
        "wide late-tap carried values");

  // a[-2] of 2 takes entry 46 at position 0, the sum is -50 and -0.78 rounds to -1
  int carry2[4] = {-5, 40, 3, 2};
  det = dm_bt_cdr_detect_wide(y, sym, 4, wide, 70, carry2, -2);
  CHECK(det == -1 - 2, "carried a[-2] reaches d[0], %lld", (long long)det);

  // the early tap is the four-state detector
  int early4[3] = {-5, 40, 3}, early8[4] = {-5, 40, 3, 0};
  CHECK(dm_bt_cdr_detect_wide(y, sym, 4, NULL, 70, early8, 3) ==
            dm_bt_cdr_detect(y, sym, 4, NULL, 70, early4, 3) &&
        early8[3] == 3, "wide early-tap detector");
}

// Register file of both builds
static void test_wide_regs(void) {
  rig_t r;
  int err;

  // eight-state build
  open_states(&r, 32, 8);
  CHECK(dm_bt_states(r.m) == 8 && dm_bt_level_entries(r.m) == 64, "eight states, 64 entries");
  CHECK(rig_read(&r, NULL, DM_MLSE_CTRL, &err) == MLSE_CTRL_STATES_8 && !err, "MLSE_CTRL.STATES 8");
  rig_write(&r, NULL, DM_MLSE_CTRL, 0xFFFFFFFFu);
  CHECK(rig_read(&r, NULL, DM_MLSE_CTRL, NULL) == (MLSE_CTRL_STATES_8 | DM_MLSE_CTRL_ENABLE),
        "STATES ignores writes");
  rig_write(&r, NULL, DM_MLSE_CTRL, 0);
  int reset_ok = 1;
  for (int i = 0; i < 64; i++)
    reset_ok &= rig_read(&r, NULL, LEVEL_WIDE(i), &err) == (uint32_t)(4096 * level_value(i >> 4)) && !err;
  CHECK(reset_ok, "LEVEL_WIDE reset 4096 lev(i >> 4), sign-extended");
  reset_ok = 1;
  for (int i = 0; i < 16; i++) reset_ok &= rig_read(&r, NULL, DM_LEVEL_TABLE(i), NULL) == (uint32_t)-12288;
  CHECK(reset_ok, "LEVEL_TABLE reaches entries 0 to 15, a = 0");
  rig_write(&r, NULL, DM_ADAPT_INIT, 0xFFFFFFFFu);
  CHECK(rig_read(&r, NULL, DM_ADAPT_INIT, NULL) == 0xFFFF01FFu, "ADAPT_INIT.BETA");
  rig_write(&r, NULL, DM_LEVEL_INIT, 0xFFFFFFFFu);
  CHECK(rig_read(&r, NULL, DM_LEVEL_INIT, NULL) == 0xFFFF01FFu, "LEVEL_INIT.BETA");
  CHECK(rig_read(&r, NULL, DM_ADAPT_TARGET, NULL) == 64, "ADAPT_TARGET, beta 0 in slicer mode");

  // INIT with L 100, alpha 0.5, beta -0.25, read through both registers
  rig_write(&r, NULL, DM_LEVEL_INIT, 100 | 128u << 16 | 0xC0u << 24);
  CHECK(rig_read(&r, NULL, DM_LEVEL_INIT, NULL) == (100 | 128u << 16 | 0xC0u << 24), "LEVEL_INIT");
  rig_write(&r, NULL, DM_LEVEL_CMD, DM_LEVEL_CMD_INIT);
  rig_idle(&r, NULL, 1);
  CHECK(dm_bt_level_entry(r.m, 52) == 20800, "INIT entry 52 with beta");
  CHECK(rig_read(&r, NULL, LEVEL_WIDE(0), NULL) == (uint32_t)-24000, "LEVEL_WIDE[0] after INIT");
  CHECK(rig_read(&r, NULL, DM_LEVEL_TABLE(0), NULL) == (uint32_t)-24000, "LEVEL_TABLE[0] alias");
  int init_ok = 1;
  for (int i = 0; i < 64; i++) init_ok &= dm_bt_level_entry(r.m, i) == dm_bt_level_init_wide(100, 128, -64, i);
  CHECK(init_ok, "every entry from the INIT");

  // writes by entry number, bytes 0 and 1
  rig_write(&r, NULL, LEVEL_WIDE(40), 0x1234);
  CHECK(dm_bt_level_entry(r.m, 40) == 0x1234, "LEVEL_WIDE[40] write");
  apb_strobed(&r, LEVEL_WIDE(40), 0x0000AB00u, 0x2, &err);
  CHECK(rig_read(&r, NULL, LEVEL_WIDE(40), NULL) == 0xFFFFAB34u && !err, "byte 1, sign-extended");
  rig_write(&r, NULL, DM_LEVEL_TABLE(5), 777);
  CHECK(dm_bt_level_entry(r.m, 5) == 777 && rig_read(&r, NULL, LEVEL_WIDE(5), NULL) == 777,
        "LEVEL_TABLE[5] writes entry 5");
  CHECK(!rig_write(&r, NULL, LEVEL_WIDE(63), 5) && dm_bt_level_entry(r.m, 63) == 5,
        "LEVEL_WIDE[63] at 0xBFC");

  // the range stays mapped whether or not the monitor is
  dm_bt_set_options(r.m, UNITS);
  CHECK(rig_read(&r, NULL, LEVEL_WIDE(63), &err) == 5 && !err, "LEVEL_WIDE with the monitor");
  CHECK(rig_read(&r, NULL, 0xAFC, &err) == 0 && err, "0xAFC stays a hole");

  // presetn restores the wide reset table and clears BETA
  r.presetn = 0;
  rig_idle(&r, NULL, 1);
  r.presetn = 1;
  reset_ok = 1;
  for (int i = 0; i < 64; i++) reset_ok &= dm_bt_level_entry(r.m, i) == 4096 * level_value(i >> 4);
  CHECK(reset_ok, "presetn entries");
  CHECK(rig_read(&r, NULL, DM_LEVEL_INIT, NULL) == DM_LEVEL_INIT_RESET &&
        rig_read(&r, NULL, DM_ADAPT_INIT, NULL) == DM_ADAPT_INIT_RESET, "BETA fields reset");
  dm_bt_free(r.m);

  // four-state build: LEVEL_WIDE 0 to 15 are LEVEL_TABLE, 16 to 63 read 0
  open_states(&r, 32, 4);
  CHECK(rig_read(&r, NULL, DM_MLSE_CTRL, &err) == MLSE_CTRL_STATES_4 && !err, "MLSE_CTRL.STATES 4");
  reset_ok = 1;
  for (int i = 0; i < 64; i++) {
    uint32_t want = i < 16 ? (uint32_t)(4096 * level_value(i >> 2)) : 0;
    reset_ok &= rig_read(&r, NULL, LEVEL_WIDE(i), &err) == want && !err;
  }
  CHECK(reset_ok, "four-state LEVEL_WIDE reset");
  CHECK(!rig_write(&r, NULL, LEVEL_WIDE(3), 0x2345) && dm_bt_level_entry(r.m, 3) == 0x2345 &&
        rig_read(&r, NULL, DM_LEVEL_TABLE(3), NULL) == 0x2345, "LEVEL_WIDE[3] is LEVEL_TABLE[3]");
  CHECK(!rig_write(&r, NULL, LEVEL_WIDE(20), 0x1111) && rig_read(&r, NULL, LEVEL_WIDE(20), &err) == 0 &&
        !err, "LEVEL_WIDE[20] ignores writes");
  int kept = 1;
  for (int i = 0; i < 16; i++) kept &= dm_bt_level_entry(r.m, i) == (i == 3 ? 0x2345 : 4096 * level_value(i >> 2));
  CHECK(kept, "no other entry changed");
  rig_write(&r, NULL, DM_ADAPT_INIT, 0xFFFFFFFFu);
  CHECK(rig_read(&r, NULL, DM_ADAPT_INIT, NULL) == DM_ADAPT_INIT_MASK, "ADAPT_INIT.BETA reads 0");
  rig_write(&r, NULL, DM_LEVEL_INIT, 100 | 128u << 16 | 0xC0u << 24);
  CHECK(rig_read(&r, NULL, DM_LEVEL_INIT, NULL) == (100 | 128u << 16), "LEVEL_INIT.BETA reads 0");
  rig_write(&r, NULL, DM_LEVEL_CMD, DM_LEVEL_CMD_INIT);
  rig_idle(&r, NULL, 1);
  init_ok = 1;
  for (int i = 0; i < 16; i++) init_ok &= dm_bt_level_entry(r.m, i) == dm_bt_level_init_entry(100, 128, i);
  CHECK(init_ok, "four-state INIT without beta");
  CHECK(dm_bt_target_beta(r.m) == 0, "beta 0");
  dm_bt_free(r.m);
}

// One learning position per late-tap vector, from 2, at entry 16a + 4a' + a''
static void test_wide_learning(void) {
  rig_t r;
  int lanes = 32;
  int8_t s[DM_BT_LANES_MAX];
  uint8_t sym[DM_BT_LANES_MAX];
  int expected[64];
  int pending = -1, position = 2, updates = 0, first_index = -1;
  const int64_t thaw = 40, freeze = 150;
  open_states(&r, lanes, 8);
  for (int p = 0; p < lanes; p++) s[p] = learn_sample[p & 3];
  for (int i = 0; i < 64; i++) expected[i] = 4096 * level_value(i >> 4);

  for (int64_t c = 0; c < 220; c++) {
    uint32_t prdata, mask;
    int err, known, mismatch = 0;
    int64_t v;
    dm_bt_begin(r.m, 1, 1);
    if (c == thaw || c == freeze)
      dm_bt_apb(r.m, 1, DM_LEVEL_CTRL, c == thaw ? 0 : DM_LEVEL_CTRL_FREEZE, 0xF, &prdata, &mask,
                &err, &known);
    dm_bt_sample(r.m, s);
    for (int i = 0; i < 64; i++) mismatch |= dm_bt_level_entry(r.m, i) != expected[i];
    CHECK(!mismatch, "wide entries in cycle %lld", (long long)c);
    int late = dm_bt_late_tap(r.m, &v, NULL, sym, NULL, NULL);
    dm_bt_end(r.m, 1);

    if (pending >= 0) {
      expected[pending]++;
      updates++;
    }
    pending = -1;
    if (late) {
      CHECK(sym[position] == (position & 3), "late tap symbol");
      if (c > thaw && c <= freeze) {
        pending = 16 * (position & 3) + 4 * ((position - 1) & 3) + ((position - 2) & 3);
        if (first_index < 0) first_index = pending;
      }
      position = position + 1 < lanes ? position + 1 : 2;
    }
  }
  CHECK(updates == (int)(freeze - 59), "wide updates while thawed (%d)", updates);

  // the first update, from vector 0 at position 2, is entry 16 * 2 + 4 * 1 + 0
  CHECK(first_index == 36, "first learned entry %d", first_index);
  dm_bt_free(r.m);
}

// Noiseless MLSE on the reset table: the eight-state trellis decides every
// symbol of y = 64 lev(a) right, with full margin
static void test_wide_mlse_lane(void) {
  rig_t r;
  int lanes = 64;
  static uint8_t sent[256][DM_BT_LANES_MAX];
  int8_t s[DM_BT_LANES_MAX];
  uint8_t sym[DM_BT_LANES_MAX], rel[DM_BT_LANES_MAX];
  const int64_t enable = 20, disable = 170, cycles = 260;
  int64_t first_decided = enable - 7, last_decided = disable - 10;
  int decided = 0, right = 1;
  open_states(&r, lanes, 8);
  for (int64_t c = 0; c < cycles; c++) {
    uint32_t prdata, mask, addr = 0, wdata = 0;
    int err, known;
    int64_t v;
    for (int p = 0; p < lanes; p++) {
      sent[c & 255][p] = rng() & 3;
      s[p] = mlse_sample[sent[c & 255][p]];
    }
    if (c == enable) addr = DM_MLSE_CTRL, wdata = DM_MLSE_CTRL_ENABLE;
    if (c == disable) addr = DM_MLSE_CTRL, wdata = 0;
    dm_bt_begin(r.m, 1, 1);
    if (addr) dm_bt_apb(r.m, 1, addr, wdata, 0xF, &prdata, &mask, &err, &known);
    dm_bt_sample(r.m, s);
    int valid = dm_bt_mlse_out(r.m, &v, sym, rel);
    v = c - DM_BT_AT_MLSE_OUT;
    CHECK(valid == (v >= first_decided && v <= last_decided), "wide mlse_out valid for vector %lld",
          (long long)v);
    if (valid) {
      decided++;
      for (int p = 0; p < lanes; p++) right &= sym[p] == sent[v & 255][p] && rel[p];
    }
    dm_bt_end(r.m, 1);
  }
  CHECK(decided == (int)(last_decided - first_decided + 1) && right, "wide noiseless decisions");
  CHECK(dm_bt_mlse_vectors(r.m) == (uint32_t)decided && dm_bt_mlse_merges(r.m) == 0,
        "MLSE_VECTORS %u", dm_bt_mlse_vectors(r.m));
  dm_bt_free(r.m);
}

// Adaptation in MLSE mode with the sequencer disabled, against a reference of
// the rules worked from the fed samples. y = 64 lev(a) with L 64 moving and
// alpha and beta starting from 64 and 32, so every error sign is set by the
// target. The cursor is 0, so taps 1 and 2 take their step one edge late with
// the pull of a full AA and BA step by the main tap, 256.
static void test_wide_adaptation(void) {
  rig_t r;
  const int mu_step = 16, move = 16;
  open_states(&r, 32, 8);
  loop_cycle(&r, DM_ADAPT_INIT, 64 | 64u << 16 | 32u << 24);
  loop_cycle(&r, DM_ADAPT_CTRL, (15u << 12) | (4u << 8) | (12u << 4) | 2u);
  loop_cycle(&r, DM_MLSE_CTRL, DM_MLSE_CTRL_ENABLE);
  loop_cycle(&r, DM_DP_CTRL, DM_DP_CTRL_PATH_MLSE);
  loop_cycle(&r, DM_UPDATE, DM_UPDATE_APPLY);
  loop_cycle(&r, DM_CTRL, DM_CTRL_COEF_OWNER);
  r.rst_n = 0;
  loop_cycle(&r, 0, 0);
  loop_cycle(&r, 0, 0);
  r.rst_n = 1;
  int64_t first = dm_bt_cycle(r.m) + 1;

  int64_t scale_acc = 64 * 256, alpha_acc = 0, beta_acc = 0;
  int64_t acc[32] = {256 * 65536};
  int64_t pend1 = 0, pend2 = 0;
  int step_a = 0, step_b = 0, beta_steps = 0, beta_pulls = 0;
  uint32_t updates = 0;
  int target_ok = 1, acc_ok = 1, count_ok = 1, path_ok = 1;
  for (int64_t c = first; c < first + 700; c++) {
    // AA and BA steps decided in the last cycle, and the pulls they make
    int64_t next_alpha = alpha_acc, next_beta = beta_acc, new1 = 0, new2 = 0;
    if (c > first && step_a) {
      next_alpha = ref_clamp(alpha_acc + step_a * move, 0, 65535);
      if (next_alpha == alpha_acc + step_a * move) new1 = step_a * 256 * move;
    }
    if (c > first && step_b) {
      next_beta = ref_clamp(beta_acc + step_b * move, -32768, 32767);
      if (next_beta == beta_acc + step_b * move) new2 = step_b * 256 * move, beta_pulls++;
    }
    acc[1] = ref_clamp(acc[1] + pend1, -(1 << 25), (1 << 25) - 1);
    acc[2] = ref_clamp(acc[2] + pend2, -(1 << 25), (1 << 25) - 1);

    // update from vector c - 60 at position 2 + (v - first) mod 30
    step_a = step_b = 0;
    if (c - first >= 64) {
      int64_t v = c - 60;
      int p = 2 + (int)((v - first) % 30);
      const int8_t *x = fed[v & 127], *before = fed[(v - 1) & 127];
      int a[5];
      for (int i = 0; i < 5; i++) a[i] = p - i >= 0 ? (x[p - i] + 48) / 32 : 0;
      int scale = (int)(scale_acc >> 8), alpha = (int)(alpha_acc >> 8);
      int beta = (int)floor_div(beta_acc, 256);
      int s = ref_sign(64 * level_value(a[0]) - ref_target(scale, alpha, beta, a[0], a[1], a[2]));
      for (int k = 1; k < 32; k++) {
        int q = p - k;
        int w = q >= 0 ? x[q] : before[q + 32];
        if (k == 1) new1 -= s * w * mu_step;
        else if (k == 2) new2 -= s * w * mu_step;
        else acc[k] = ref_clamp(acc[k] - s * w * mu_step, -(1 << 25), (1 << 25) - 1);
      }
      int level = 256 * level_value(a[0]) + alpha * level_value(a[1]) + beta * level_value(a[2]);
      scale_acc = ref_clamp(scale_acc + s * ref_sign(level) * move, 0, (1 << 17) - 1);
      if (p >= 3) {
        int t1 = ref_target(scale, alpha, beta, a[1], a[2], a[3]);
        step_a = -s * ref_sign(64 * level_value(a[1]) - t1);
      }
      if (p >= 4) {
        int t2 = ref_target(scale, alpha, beta, a[2], a[3], a[4]);
        step_b = -s * ref_sign(64 * level_value(a[2]) - t2);
        beta_steps += step_b != 0;
      }
      updates++;
    }
    pend1 = new1;
    pend2 = new2;

    // AA and BA load at the edge ending the first cycle of MLSE mode
    alpha_acc = c == first ? 64 * 256 : next_alpha;
    beta_acc = c == first ? 32 * 256 : next_beta;

    uint8_t sym[DM_BT_LANES_MAX];
    int64_t late_v;
    int mlse;
    if (dm_bt_late_tap(r.m, &late_v, NULL, sym, NULL, &mlse)) {
      path_ok &= mlse == (late_v > first);
      for (int p = 0; p < 32; p++) path_ok &= sym[p] == (fed[late_v & 127][p] + 48) / 32;
    }
    loop_cycle(&r, 0, 0);
    target_ok &= dm_bt_target_scale(r.m) == (int)(scale_acc >> 8) &&
                 dm_bt_target_alpha(r.m) == (int)(alpha_acc >> 8) &&
                 dm_bt_target_beta(r.m) == (int)floor_div(beta_acc, 256);
    for (int k = 1; k < 32; k++) acc_ok &= dm_bt_adapt_acc(r.m, k) == acc[k];
    count_ok &= dm_bt_adapt_updates(r.m) == updates;
  }
  CHECK(path_ok, "late tap carries the MLSE decisions from vector first + 1");
  CHECK(target_ok, "L, alpha and beta");
  CHECK(acc_ok, "tap accumulators, taps 1 and 2 one edge late");
  CHECK(count_ok, "ADAPT_UPDATES");
  CHECK(beta_steps > 100 && beta_pulls > 100, "reference made %d beta steps, %d pulls", beta_steps,
        beta_pulls);
  uint32_t word = rig_read(&r, NULL, DM_ADAPT_TARGET, NULL);
  CHECK(word >> 24 == ((uint32_t)dm_bt_target_beta(r.m) & 0xFF) && (word & 0x1FF) ==
        (uint32_t)dm_bt_target_scale(r.m), "ADAPT_TARGET 0x%08x", word);

  // slicer mode clears AA and BA
  loop_cycle(&r, DM_MLSE_CTRL, 0);
  loop_cycle(&r, 0, 0);
  CHECK(dm_bt_target_alpha(r.m) == 0 && dm_bt_target_beta(r.m) == 0, "slicer mode clears beta");
  dm_bt_free(r.m);
}

// Step of AA or BA decided in cycle j of the dither run, j = 0 being its idle
// cycle, without decision steps. Each round is 8720 cycles from settle +.
static void dither_schedule(int64_t j, int wide, int *da, int *db) {
  *da = *db = 0;
  if (j <= 0) return;
  if (j <= 4) {
    *da = 1;
    return;
  }
  int64_t k = (j - 5) % 8720;
  int on_beta = wide && ((j - 5) / 8720) % 2;
  int step = 0, beta = on_beta;
  if (k >= 4352 && k < 4360) step = -1;
  if (k >= 8712) {
    step = 1;
    if (wide && k >= 8716) beta = !on_beta;
  }
  if (beta) *db = step;
  else *da = step;
}

// The dither in turn on AA and BA, from alpha 100 and beta 10. The noiseless
// late tap has no low-margin flag, so every decision is 0 and only the ramps
// move the accumulators, by one alpha or beta LSB each.
static void test_wide_dither(int states) {
  rig_t r;
  open_states(&r, 32, states);
  loop_cycle(&r, DM_ADAPT_INIT, 64 | 100u << 16 | 10u << 24);
  loop_cycle(&r, DM_ADAPT_CTRL, (15u << 12) | (6u << 8) | (12u << 4) | 6u);
  loop_cycle(&r, DM_MLSE_CTRL, DM_MLSE_CTRL_ENABLE);
  loop_cycle(&r, DM_DP_CTRL, DM_DP_CTRL_PATH_MLSE);
  loop_cycle(&r, DM_UPDATE, DM_UPDATE_APPLY);
  loop_cycle(&r, DM_CTRL, DM_CTRL_COEF_OWNER);
  r.rst_n = 0;
  loop_cycle(&r, 0, 0);
  r.rst_n = 1;
  int64_t first = dm_bt_cycle(r.m) + 1;
  int wide = states == 8;
  int alpha = 100, beta = wide ? 10 : 0, da = 0, db = 0, ok = 1, beta_moves = 0;
  int64_t bad = -1;
  for (int64_t c = first; c < first + 2 * 8720 + 40; c++) {
    if (c > first + 1) {
      alpha += da;
      beta += db;
      beta_moves += db != 0;
    }
    dither_schedule(c - (first + 1), wide, &da, &db);
    loop_cycle(&r, 0, 0);
    int got = dm_bt_target_alpha(r.m) == (c == first ? 100 : alpha) &&
              dm_bt_target_beta(r.m) == (c == first ? beta : beta);
    if (!got && bad < 0) bad = c - first;
    ok &= got;
  }
  CHECK(ok, "%d-state dither ramps, first miss at cycle %lld (alpha %d beta %d)", states,
        (long long)bad, dm_bt_target_alpha(r.m), dm_bt_target_beta(r.m));
  CHECK(beta_moves == (wide ? 16 : 0), "%d BA ramp steps", beta_moves);
  CHECK(alpha == 104 && beta == (wide ? 10 : 0), "third round starts on AA at +4");
  dm_bt_free(r.m);
}

// SNR estimate of the eight-state build: positions from 2 and the target with
// beta. The host owns the shadow bank, so L, alpha and beta stay at their loads.
static void test_wide_snr(void) {
  rig_t r;
  open_states(&r, 32, 8);
  dm_bt_set_options(r.m, UNITS);
  mon_cycle(&r, 6, 1, DM_SNR_CFG, 4);
  mon_cycle(&r, 6, 1, DM_ADAPT_INIT, 64 | 40u << 16 | 0xECu << 24);
  mon_cycle(&r, 6, 1, DM_MLSE_CTRL, DM_MLSE_CTRL_ENABLE);
  mon_cycle(&r, 6, 0, 0, 0);
  CHECK(dm_bt_target_alpha(r.m) == 40 && dm_bt_target_beta(r.m) == -20, "alpha 40, beta -20 loaded");
  CHECK(mon_cycle(&r, 6, 0, DM_ADAPT_TARGET, 0) == (64 | 40u << 16 | 0xECu << 24), "ADAPT_TARGET");
  while (dm_bt_cycle(r.m) < 87) mon_cycle(&r, 6, 0, 0, 0);
  uint64_t signal = 0, error = 0;
  for (int v = 0; v < 16; v++) {
    int p = v + 2;
    int t = ref_target(64, 40, -20, mon_sent[v][p], mon_sent[v][p - 1], mon_sent[v][p - 2]);
    int y = 4 * mon_fed[v][p];
    signal += (uint64_t)(t * t);
    error += (uint64_t)((y - t) * (y - t));
  }
  CHECK(dm_bt_mon_snr_windows(r.m) == 1, "first wide window in cycle 88");
  CHECK(dm_bt_mon_snr_signal(r.m) == signal && dm_bt_mon_snr_error(r.m) == error,
        "wide S %llu E %llu, expected %llu %llu", (unsigned long long)dm_bt_mon_snr_signal(r.m),
        (unsigned long long)dm_bt_mon_snr_error(r.m), (unsigned long long)signal,
        (unsigned long long)error);
  dm_bt_free(r.m);
}

// Register table of the lane testbench against the model's register file:
// every RW entry resets to the table's value and reads back the table's mask
// of an all-ones write, in both builds
int         tb_bt_open(int lanes);
int         tb_reg_count(void);
const char *tb_reg_name(int index);
int         tb_reg_addr(const char *name);
int         tb_reg_entries(const char *name);
unsigned    tb_reg_reset(const char *name, int entry);
int         tb_reg_access(const char *name);
unsigned    tb_reg_entry_mask(const char *name, int entry);
int         tb_reg_sign_bits(const char *name);
int         tb_reg_mapped(int addr);
unsigned    tb_field_mask(const char *name);

static void test_wide_dpi_table(int states) {
  rig_t r;
  memset(&r, 0, sizeof(r));
  dm_dpi_set_states(states);
  CHECK(tb_bt_open(32) == 0, "DPI model opens");
  r.m = dm_dpi_model();
  r.lanes = 32;
  r.rst_n = r.presetn = r.tready = 1;
  dm_bt_set_options(r.m, UNITS);
  CHECK(dm_bt_states(r.m) == states, "DPI model has %d states", states);
  // resets first, since LEVEL_TABLE and LEVEL_WIDE share entries 0 to 15
  int resets = 0, masks = 0, entries = 0;
  for (int pass = 0; pass < 2; pass++) {
    for (int i = 0; i < tb_reg_count(); i++) {
      const char *name = tb_reg_name(i);
      if (tb_reg_access(name) != 0) continue;
      uint32_t base = (uint32_t)tb_reg_addr(name);
      int bits = tb_reg_sign_bits(name);
      for (int e = 0; e < tb_reg_entries(name); e++) {
        uint32_t addr = base + 4u * (uint32_t)e;
        if (pass == 0) {
          uint32_t reset = rig_read(&r, NULL, addr, NULL);
          uint32_t want = tb_reg_reset(name, e);
          if (!strcmp(name, "PRESET_COEF") || !strcmp(name, "PRESET_CURSOR")) want = reset;
          if (bits && (want >> (bits - 1) & 1)) want |= ~((1u << bits) - 1);
          resets += reset == want;
          CHECK(reset == want, "%d states: %s[%d] resets to 0x%08x, table 0x%08x", states, name,
                e, reset, want);
          entries++;
          continue;
        }

        // the lane's side effects are left off as the testbench leaves them
        uint32_t value = 0xFFFFFFFFu;
        if (!strcmp(name, "CTRL")) value &= ~DM_CTRL_COEF_OWNER;
        if (!strcmp(name, "SEQ_CTRL")) value &= ~DM_SEQ_CTRL_AUTO;
        rig_write(&r, NULL, addr, value);
        uint32_t mask = tb_reg_entry_mask(name, e) & value;
        if (!strcmp(name, "MLSE_CTRL")) mask |= (uint32_t)states << 8;
        if (bits && (mask >> (bits - 1) & 1)) mask |= ~((1u << bits) - 1);
        uint32_t seen = rig_read(&r, NULL, addr, NULL);
        masks += seen == mask;
        CHECK(seen == mask, "%d states: %s[%d] reads 0x%08x after all ones, table 0x%08x", states,
              name, e, seen, mask);
      }
    }
  }
  CHECK(resets == entries && masks == entries, "%d resets and %d masks of %d entries", resets,
        masks, entries);
  CHECK(tb_reg_mapped(0xB00) && tb_reg_mapped(0xBFC) && !tb_reg_mapped(0xAFC), "LEVEL_WIDE mapped");
  CHECK(tb_field_mask("MLSE_CTRL.STATES") == 0xF00u && tb_field_mask("ADAPT_INIT.BETA") == 0xFF000000u,
        "field masks");
  tb_bt_open(32);
  dm_dpi_set_states(4);
}

// Full-length check of the testbench in the eight-state build against the
// trellis invariant of the reference model on a random table and uniform y
// with SHIFT 0, where metrics cap and events are common. The stream opens
// with 64 noiseless symbols, so both full-length runs, one from symbol 0 and
// one from symbol 16, are in one state before the first block of uniform y.
void tb_viterbi_reset(int shift);
void tb_viterbi_table(int index, int value);
void tb_viterbi_push(int64_t vector, const uint32_t *y, const uint32_t *lane_sym, int lane_mlse);
int  tb_viterbi_finish(int64_t *blocks, int64_t *deficit_events, int64_t *merge_events,
                       int64_t *mismatched_blocks);

static void pack(uint32_t *words, int lsb, int width, unsigned value) {
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    if (value >> i & 1) words[bit >> 5] |= 1u << (bit & 31);
  }
}

static void test_wide_viterbi(void) {
  enum { LANES = 32, VECTORS = 3000, N = 16 + LANES * VECTORS };
  static int16_t y[N];
  static uint8_t sym[N];
  int16_t table[64];
  for (int i = 0; i < 64; i++) table[i] = (int16_t)((int)(rng() % 601) - 300);
  uint8_t a[N + 2] = {0};
  for (int q = 0; q < N; q++) {
    a[q + 2] = (uint8_t)(rng() & 3);
    y[q] = (int16_t)(q < 64 ? table[16 * a[q + 2] + 4 * a[q + 1] + a[q]] : (int)(rng() % 601) - 300);
  }

  // the lane's decisions are the model's blocks, cut from symbol 16 on
  for (int k = 1; k + 1 < VECTORS; k++) {
    int merge;
    uint8_t rel[32];
    dm_bt_mlse8_block(&y[16 + LANES * k - 16], table, 0, 0, &sym[16 + LANES * k], rel, &merge);
  }
  dm_dpi_set_states(8);
  tb_bt_open(LANES);
  tb_viterbi_reset(0);
  for (int i = 0; i < 64; i++) tb_viterbi_table(i, table[i]);
  for (int k = 0; k < VECTORS; k++) {
    uint32_t y_words[10] = {0}, sym_words[2] = {0};
    for (int p = 0; p < LANES; p++) {
      pack(y_words, 10 * p, 10, (uint16_t)y[16 + LANES * k + p] & 0x3FFu);
      pack(sym_words, 2 * p, 2, sym[16 + LANES * k + p]);
    }
    tb_viterbi_push(k, y_words, sym_words, 1);
  }
  int64_t blocks, events, merges, mismatched;
  int failed = tb_viterbi_finish(&blocks, &events, &merges, &mismatched);
  dm_bt_mlse8_stats_t stats;
  dm_bt_mlse8_invariant(y, N, table, 0, &stats);
  CHECK(!failed && mismatched == 0, "eight-state full-length check, %lld mismatched blocks",
        (long long)mismatched);
  CHECK(blocks == VECTORS - 2 && stats.blocks == VECTORS - 1, "blocks %lld and %lld",
        (long long)blocks, (long long)stats.blocks);
  CHECK(events == stats.events && merges == stats.merge_events && events > 0,
        "events %lld (merge %lld), invariant %lld (merge %lld)", (long long)events,
        (long long)merges, (long long)stats.events, (long long)stats.merge_events);
  CHECK(stats.clean_differs == 0, "invariant holds");
  printf("INFO    eight-state full-length check: %lld blocks, %lld events, %lld merge events\n",
         (long long)blocks, (long long)events, (long long)merges);
  tb_bt_open(LANES);
  dm_dpi_set_states(4);
}

int main(void) {
  test_arithmetic();
  test_passthrough();
  test_cursor();
  test_ffe_random();
  test_ingress();
  test_los();
  test_precode();
  test_prbs();
  test_prbs_zero();
  test_stream();
  test_regs();
  test_priority();
  test_presetn();
  test_preset_list();
  test_mlse_kernels();
  test_mlse_modulo();
  test_mlse_random();
  test_level_arithmetic();
  test_level_host();
  test_level_learning();
  test_mlse_lane();
  test_regs_mlse();
  test_loop_arithmetic();
  test_seq_acquisition();
  test_seq_causes();
  test_lock_drift();
  test_cdr_lane();
  test_adaptation();
  test_seq_ranking();
  test_regs_loops();
  test_regs_units();
  test_cal_update();
  test_cal_meet();
  test_cal_channel();
  test_mon_kernels();
  test_mon_counters();
  test_mon_snr();
  test_mon_hist();
  test_wide_arithmetic();
  test_wide_regs();
  test_wide_learning();
  test_wide_mlse_lane();
  test_wide_adaptation();
  test_wide_dither(4);
  test_wide_dither(8);
  test_wide_snr();
  test_wide_dpi_table(4);
  test_wide_dpi_table(8);
  test_wide_viterbi();
  if (failures) {
    printf("%d checks failed\nTEST FAILED\n", failures);
    return 1;
  }
  printf("%d checks\nTEST PASSED\n", checks);
  return 0;
}
