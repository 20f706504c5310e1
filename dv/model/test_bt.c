// =============================================================================
// test_bt.c : self-test of the bit-true lane model
// =============================================================================
#include "dm_bt.h"
#include "../../sw/dm_lane_regs.h"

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
  rig_write(&r, NULL, DM_INGRESS_SLICE(3), DM_SLICE_ALIGN | (768u << 16) | 5u);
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

  // a window keeps the length it opened with, the levels come at its end,
  // both as the registers stand when the vector leaves the ingress
  rig_open(&r, 32);
  rig_write(&r, NULL, DM_LOS_THRESH, (56u << 8) | 77u);
  rig_write(&r, NULL, DM_LOS_TIME, (252u << 16) | (182u << 8) | 2u);
  r.rst_n = 0;
  rig_idle(&r, NULL, 1);
  r.rst_n = 1;
  first = dm_bt_cycle(r.m) + 1;
  for (int i = 0; i < 41; i++) los_step(&r, 60, &los, &last);
  CHECK(los, "still asserted under the old counts");

  // presetn in the cycle in which vector first + 44, the first of its window,
  // leaves the ingress
  for (int i = 0; i < 7; i++) los_step(&r, 60, &los, &last);
  r.presetn = 0;
  los_step(&r, 60, &los, &last);
  r.presetn = 1;
  release = -1;
  for (int i = 0; i < 30; i++) {
    los_step(&r, 60, &los, &last);
    if (!los && release < 0) release = last;
  }
  CHECK(release == first + 47, "window of four ends with the defaults, %lld",
        (long long)(release - first));
  dm_bt_free(r.m);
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

static void prbs_vector_samples(prbs_gen_t *g, int8_t *s, int lanes) {
  static const int gray_to_level[4] = {0, 1, 3, 2};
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
  CHECK(rig_read(&r, NULL, 0x400, &err) == 0 && err, "kept range errs");
  CHECK(rig_read(&r, NULL, 0xFFC, &err) == 0 && err, "top of map errs");
  CHECK(rig_write(&r, NULL, DM_STATUS, 0xFF), "RO write errs");
  CHECK(rig_read(&r, NULL, DM_UPDATE, &err) == 0 && !err, "WO reads 0");

  // strobes and sign extension
  rig_write(&r, NULL, DM_SLICER_THR_HI, 0x3FF);
  CHECK(rig_read(&r, NULL, DM_SLICER_THR_HI, &err) == 0xFFFFFFFFu, "sext");
  dm_bt_begin(r.m, 1, 1);
  dm_bt_apb(r.m, 1, DM_SLICER_CFG, 0x00AA0011u, 0x4, &prdata, &mask, &err, &known);
  dm_bt_end(r.m, 1);
  CHECK(rig_read(&r, NULL, DM_SLICER_CFG, &err) == 0x00AA0040u, "byte 2 only");
  dm_bt_begin(r.m, 1, 1);
  dm_bt_apb(r.m, 1, DM_CTRL, 0xFFFFFFFFu, 0x0, &prdata, &mask, &err, &known);
  dm_bt_end(r.m, 1);
  CHECK(!err && rig_read(&r, NULL, DM_CTRL, NULL) == 0, "no strobe, no change");
  rig_write(&r, NULL, DM_DP_CTRL, 0xFF);
  CHECK(rig_read(&r, NULL, DM_DP_CTRL, NULL) == DM_DP_CTRL_MASK, "DP_CTRL bits");
  rig_write(&r, NULL, DM_INGRESS_SLICE(2), 0xFFFFFFFFu);
  CHECK(rig_read(&r, NULL, DM_INGRESS_SLICE(2), NULL) == DM_SLICE_MASK, "slice bits");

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
static void test_regs_mlse(void) {
  rig_t r;
  int err;
  rig_open(&r, 32);

  CHECK(rig_read(&r, NULL, DM_MLSE_CTRL, &err) == DM_MLSE_CTRL_RESET && !err, "MLSE_CTRL reset");
  CHECK(rig_read(&r, NULL, DM_MLSE_CFG, &err) == 0x00030040u && !err, "MLSE_CFG reset");
  CHECK(rig_read(&r, NULL, DM_MLSE_MERGES, &err) == 0 && !err, "MLSE_MERGES reset");
  CHECK(rig_read(&r, NULL, DM_MLSE_VECTORS, &err) == 0 && !err, "MLSE_VECTORS reset");
  CHECK(rig_read(&r, NULL, DM_MLSE_CMD, &err) == 0 && !err, "MLSE_CMD reads 0");
  CHECK(rig_read(&r, NULL, DM_LEVEL_CTRL, &err) == 0x21 && !err, "LEVEL_CTRL reset");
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
  CHECK(rig_read(&r, NULL, DM_MLSE_CTRL, NULL) == DM_MLSE_CTRL_MASK, "MLSE_CTRL bits");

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
  CHECK(rig_read(&r, NULL, DM_MLSE_CTRL, NULL) == 0, "MLSE_CTRL after presetn");
  dm_bt_free(r.m);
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
  test_stream();
  test_regs();
  test_priority();
  test_presetn();
  test_mlse_kernels();
  test_mlse_modulo();
  test_mlse_random();
  test_level_arithmetic();
  test_level_host();
  test_level_learning();
  test_mlse_lane();
  test_regs_mlse();
  if (failures) {
    printf("%d checks failed\nTEST FAILED\n", failures);
    return 1;
  }
  printf("%d checks\nTEST PASSED\n", checks);
  return 0;
}
