// =============================================================================
// ffe_dpi.c : FFE unit stimulus and bit-true comparison
// =============================================================================
#include "svdpi.h"

#include "../../model/dm_bt.h"
#include "../../model/dm_presets.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define QUIET_CYCLES   12     // bank state is compared after this long without a request
#define PLAN_RING      16
#define HOST_QUEUE     128
#define SET_BITS       (5 + 10 * DM_BT_TAPS)
#define PRESETS        DM_PRESETS

enum { HOST_NONE, HOST_SHADOW, HOST_STAGING, HOST_COMMIT, HOST_PUBLISH, HOST_BOTH };

typedef struct {
  int op;
  int index;
  int data;
} host_op_t;

typedef struct {
  int adapt_commit;
  int seq_preset;
  int seq_shadow;
  int host_op;             // HOST_COMMIT or HOST_BOTH placed at a fixed cycle
  int index;               // preset of a planned load or publish
} plan_t;

typedef struct {
  int16_t coef[DM_BT_TAPS];
  int     cursor;
} set_t;

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
static dm_bt_t  *model;
static int       lanes;
static int64_t   cycle = -1;
static int64_t   cycles_total;
static uint64_t  rng;
static char      message[512];
static int       trace;

static int       sample_mode;
static int64_t   sample_mode_until;
static int       scenario;
static int64_t   scenario_until;
static int       adapt_enable;
static int64_t   reset_at = 300;
static int       reset_len;
static int       preset_reset;
static int64_t   last_request = -100;
static host_op_t host_queue[HOST_QUEUE];
static int       host_head, host_count;
static plan_t    plan[PLAN_RING];

static int8_t    vectors[8][DM_BT_LANES_MAX];  // lane vectors by number & 7

// Preset list and bank hold as the testbench predicts them
static set_t     ref_preset[PRESETS];
static int       preset_sel;          // select driven in the last cycle
static set_t     readback_expect;     // registered readback of that select
static int       hold;
static int64_t   hold_until;
static int       load_check;          // a preset load was driven in the last cycle
static set_t     load_expect;
static int       hold_check;          // a lone host commit was driven under hold
static int       hold_count;

// counters for the report
static long      n_compared, n_valid, n_host_commits, n_adapt_commits, n_seq_preset,
                 n_seq_shadow, n_publish, n_owner, n_collide, n_quiet_checks,
                 n_resets, n_hold_drops, n_hold_cycles, n_sel_changes, n_readback;
static long      n_publish_to[PRESETS], n_load_of[PRESETS];

// -----------------------------------------------------------------------------
// Random numbers
// -----------------------------------------------------------------------------
static uint64_t next_u64(void) {
  rng ^= rng << 13;
  rng ^= rng >> 7;
  rng ^= rng << 17;
  return rng;
}

static int below(int n) { return (int)(next_u64() % (uint64_t)n); }

static int chance(int percent) { return below(1000) < percent * 10; }

// -----------------------------------------------------------------------------
// Packed vectors
// -----------------------------------------------------------------------------
static uint32_t get_bits(const svBitVecVal *v, int lo, int width) {
  uint64_t x = v[lo >> 5];
  if ((lo & 31) + width > 32) x |= (uint64_t)v[(lo >> 5) + 1] << 32;
  return (uint32_t)(x >> (lo & 31)) & ((1u << width) - 1);
}

static int sext(uint32_t value, int bits) {
  uint32_t sign = 1u << (bits - 1);
  return (int)(value ^ sign) - (int)sign;
}

static void unpack_set(const svBitVecVal *v, int16_t *coef, int *cursor) {
  for (int k = 0; k < DM_BT_TAPS; k++) coef[k] = (int16_t)sext(get_bits(v, 10 * k, 10), 10);
  *cursor = (int)get_bits(v, 10 * DM_BT_TAPS, 5);
}

// -----------------------------------------------------------------------------
// Reference of the preset list
// -----------------------------------------------------------------------------
static void preset_list_reset(void) {
  for (int i = 0; i < PRESETS; i++) {
    for (int k = 0; k < DM_BT_TAPS; k++) ref_preset[i].coef[k] = (int16_t)dm_preset_reset[i][k];
    ref_preset[i].cursor = dm_preset_reset[i][DM_BT_TAPS] & 31;
  }
}

// Returns the first tap that differs, DM_BT_TAPS for the cursor, -1 if equal
static int set_differs(const set_t *want, const int16_t *coef, int cursor) {
  for (int k = 0; k < DM_BT_TAPS; k++)
    if (want->coef[k] != coef[k]) return k;
  return want->cursor != cursor ? DM_BT_TAPS : -1;
}

// -----------------------------------------------------------------------------
// Stimulus: samples
// -----------------------------------------------------------------------------
static void make_vector(int8_t *s) {
  if (cycle >= sample_mode_until) {
    sample_mode = below(6);
    sample_mode_until = cycle + 20 + below(200);
  }
  static const int8_t pam[4] = {-96, -32, 32, 96};
  int fill = below(2) ? 127 : -128;
  int impulse = below(lanes);
  for (int p = 0; p < lanes; p++) {
    switch (sample_mode) {
      case 0: s[p] = (int8_t)below(256); break;
      case 1: s[p] = (int8_t)(below(2) ? 127 : -128); break;
      case 2: s[p] = (int8_t)(pam[below(4)] + below(9) - 4); break;
      case 3: s[p] = (int8_t)(p == impulse ? (below(2) ? 100 : -100) : 0); break;
      case 4: s[p] = (int8_t)fill; break;
      default: s[p] = (int8_t)(below(2) ? below(256) : (below(2) ? 127 : -128)); break;
    }
  }
}

// -----------------------------------------------------------------------------
// Stimulus: coefficient words
// -----------------------------------------------------------------------------
static int coef_word(int index, int style, int cursor) {
  if (index == DM_BT_CURSOR_INDEX) return cursor;
  switch (style) {
    case 0: return (below(81) - 40) & 0x3FF;
    case 1: return below(1024);
    case 2: return below(2) ? 0x1FF : 0x200;
    default: return index == cursor ? 0x100 : (below(17) - 8) & 0x3FF;
  }
}

static void host_push(int op, int index, int data) {
  if (host_count >= HOST_QUEUE) return;
  host_op_t *h = &host_queue[(host_head + host_count) % HOST_QUEUE];
  h->op = op;
  h->index = index;
  h->data = data;
  host_count++;
}

static void queue_set(int op) {
  int style = below(4);
  int cursor = below(32);
  int order = below(2);
  for (int i = 0; i <= DM_BT_TAPS; i++) {
    int index = order ? DM_BT_TAPS - i : i;
    host_push(op, index, coef_word(index, style, cursor));
  }
}

// -----------------------------------------------------------------------------
// Scenario choice
// -----------------------------------------------------------------------------
// 0 host programs sets and commits, 1 adaptation owns the shadow bank,
// 2 commit collisions at offsets -2..+2, 3 staging, publish and preset loads,
// 4 bank hold with host commits, publishes and preset loads inside it
static void choose_scenario(void) {
  scenario = below(5);
  scenario_until = cycle + 150 + below(450);
}

static int in_guard(int64_t t) { return t >= reset_at && t < reset_at + reset_len; }

// -----------------------------------------------------------------------------
// One cycle of stimulus decisions, after dm_bt_begin
// -----------------------------------------------------------------------------
typedef struct {
  int wr_shadow, wr_staging, wr_index, wr_data, commit, publish, owner_wr, owner_req;
  int adapt_wr, adapt_index, adapt_data, adapt_commit, seq_preset, seq_shadow;
  int publish_index, preset_sel, seq_index, seq_hold;
} stim_t;

static void decide(stim_t *st, int rst_n, int rtl_pending) {
  memset(st, 0, sizeof(*st));
  int owner = dm_bt_owner(model);
  int guard = in_guard(cycle) || !rst_n;
  plan_t *now = &plan[cycle % PLAN_RING];

  if (cycle >= scenario_until && host_count == 0) choose_scenario();

  // owner hand-over at scenario edges, only while nothing is pending
  int want_owner = scenario == 1 ? 1 : 0;
  int model_pending = dm_bt_pending(model);
  if (want_owner != owner && host_count == 0 && !model_pending && !rtl_pending && !guard &&
      !now->host_op && !now->seq_preset && !now->seq_shadow && !now->adapt_commit) {
    st->owner_wr = 1;
    st->owner_req = want_owner;
    n_owner++;
    last_request = cycle;
    memset(now, 0, sizeof(*now));
    return;
  }

  // planned collisions
  if (!guard) {
    if (now->host_op && owner == 0) {
      st->commit = 1;
      st->publish = now->host_op == HOST_BOTH;
      st->publish_index = now->index;
    }
    st->seq_preset = now->seq_preset;
    st->seq_index = now->index;
    st->seq_shadow = now->seq_shadow;
    st->adapt_commit = now->adapt_commit;
  }
  memset(now, 0, sizeof(*now));

  // host queue, one access per cycle
  if (!st->commit && host_count > 0) {
    host_op_t *h = &host_queue[host_head];
    int blocked = (h->op == HOST_SHADOW || h->op == HOST_COMMIT || h->op == HOST_BOTH) && owner;
    int needs_lane = h->op == HOST_COMMIT || h->op == HOST_PUBLISH || h->op == HOST_BOTH;
    if (blocked) {
      host_head = (host_head + 1) % HOST_QUEUE;
      host_count--;
    } else if (!(needs_lane && guard) && chance(70)) {
      st->wr_shadow = h->op == HOST_SHADOW;
      st->wr_staging = h->op == HOST_STAGING;
      st->wr_index = h->index;
      st->wr_data = h->data;
      st->commit = h->op == HOST_COMMIT || h->op == HOST_BOTH;
      st->publish = h->op == HOST_PUBLISH || h->op == HOST_BOTH;
      if (st->publish) {
        st->wr_index = 0;
        st->publish_index = h->index;
      }
      host_head = (host_head + 1) % HOST_QUEUE;
      host_count--;
    }
  }

  // new programs
  if (host_count == 0) {
    switch (scenario) {
      case 0:
        if (chance(5)) {
          queue_set(HOST_SHADOW);
          host_push(HOST_COMMIT, 0, 0);
        } else if (chance(10)) {
          int index = below(DM_BT_TAPS + 1);
          host_push(HOST_SHADOW, index, coef_word(index, below(4), below(32)));
          if (chance(50)) host_push(HOST_COMMIT, 0, 0);
        }
        break;
      case 1:
        if (chance(3)) {
          queue_set(HOST_STAGING);
          host_push(HOST_PUBLISH, below(PRESETS), 0);
        } else if (chance(6)) {
          // adaptation commit against a sequencer request at offsets -2..+2
          int base = 3 + below(4);
          plan_t *a = &plan[(cycle + base) % PLAN_RING];
          plan_t *b = &plan[(cycle + base + below(5) - 2) % PLAN_RING];
          a->adapt_commit = 1;
          if (below(2)) b->seq_preset = 1;
          else b->seq_shadow = 1;
          n_collide++;
        }
        break;
      case 2:
        if (chance(8)) {
          int base = 3 + below(4);
          int offset = below(5) - 2;
          plan_t *a = &plan[(cycle + base) % PLAN_RING];
          plan_t *b = &plan[(cycle + base + offset) % PLAN_RING];
          a->host_op = below(4) ? HOST_COMMIT : HOST_BOTH;
          a->index = below(PRESETS);
          switch (below(3)) {
            case 0:
              b->seq_preset = 1;
              b->index = below(PRESETS);
              break;
            case 1: b->seq_shadow = 1; break;
            default: b->adapt_commit = 1; break;
          }
          if (below(3) == 0) {
            plan_t *c = &plan[(cycle + base + below(5) - 2) % PLAN_RING];
            c->seq_preset = 1;
            c->index = below(PRESETS);
          }
          n_collide++;
          int index = below(DM_BT_TAPS + 1);
          host_push(HOST_SHADOW, index, coef_word(index, 0, below(32)));
        }
        break;
      case 3:
        if (chance(4)) {
          queue_set(HOST_STAGING);
          host_push(below(2) ? HOST_PUBLISH : HOST_BOTH, below(PRESETS), 0);
        } else if (chance(10)) {
          int index = below(DM_BT_TAPS + 1);
          host_push(below(2) ? HOST_STAGING : HOST_SHADOW, index, coef_word(index, 3, below(32)));
        }
        break;
      default:
        if (chance(5)) {
          queue_set(below(2) ? HOST_SHADOW : HOST_STAGING);
          host_push(below(3) ? HOST_COMMIT : HOST_BOTH, below(PRESETS), 0);
        } else if (chance(6)) {
          host_push(HOST_COMMIT, 0, 0);
        } else if (chance(4)) {
          host_push(HOST_PUBLISH, below(PRESETS), 0);
        }
        break;
    }
  }

  // adaptation and sequencer ports
  if (chance(2)) adapt_enable = !adapt_enable;
  if (scenario == 1 || chance(5)) {
    if (chance(40)) {
      st->adapt_wr = 1;
      st->adapt_index = below(DM_BT_TAPS + 1);
      st->adapt_data = coef_word(st->adapt_index, below(4), below(32));
    }
    if (!guard && chance(scenario == 1 ? 6 : 1)) st->adapt_commit = 1;
  }
  if (!guard && scenario != 2) {
    if (chance(scenario == 3 || scenario == 1 ? 2 : scenario == 4 && hold ? 3 : 0)) {
      st->seq_preset = 1;
      st->seq_index = below(PRESETS);
    }
    if (chance(scenario == 1 ? 2 : 0)) st->seq_shadow = 1;
  }
  if (guard) st->adapt_commit = st->seq_preset = st->seq_shadow = 0;

  // bank hold, in long stretches in scenario 4 and in short ones elsewhere
  if (cycle >= hold_until) {
    hold = scenario == 4 ? !hold : chance(1);
    hold_until = cycle + (scenario == 4 ? 20 + below(200) : 1 + below(8));
  }
  st->seq_hold = hold;

  // readback select, changed now and then
  st->preset_sel = preset_sel;
  if (chance(3)) {
    st->preset_sel = below(PRESETS);
    n_sel_changes += st->preset_sel != preset_sel;
  }

  // the loops are held in reset with the lane, so their ports stay quiet
  if (!rst_n) st->adapt_wr = 0;
}

// -----------------------------------------------------------------------------
// Exported functions
// -----------------------------------------------------------------------------
#ifdef __cplusplus
extern "C" {
#endif

int ffe_dpi_init(int seed, int width, int total, int options) {
  lanes = width;
  cycles_total = total;
  rng = 0x9E3779B97F4A7C15ull ^ (uint64_t)(uint32_t)seed * 0x2545F4914F6CDD1Dull;
  if (!rng) rng = 1;
  model = dm_bt_create(lanes);
  if (!model) return -1;
  dm_bt_set_options(model, DM_BT_OPT_BYPASS_INGRESS | (uint32_t)options);
  choose_scenario();
  preset_list_reset();
  readback_expect = ref_preset[0];
  reset_len = 2;
  trace = getenv("FFE_DPI_TRACE") != NULL;
  return 0;
}

const char *ffe_dpi_message(void) { return message; }

void ffe_dpi_report(void) {
  printf("ffe: %lld cycles, %ld vectors compared (%ld outputs), %ld host commits, "
         "%ld adaptation commits, %ld preset loads, %ld sequencer shadow commits, "
         "%ld publishes, %ld owner changes, %ld collisions, %ld quiet bank checks, "
         "%ld resets\n",
         (long long)cycle + 1, n_valid, n_compared, n_host_commits, n_adapt_commits,
         n_seq_preset, n_seq_shadow, n_publish, n_owner, n_collide, n_quiet_checks,
         n_resets);
  printf("ffe: publishes to presets 0..3: %ld %ld %ld %ld, loads of presets 0..3: "
         "%ld %ld %ld %ld, %ld select changes, %ld readback checks, %ld hold cycles, "
         "%ld host commits dropped under hold\n",
         n_publish_to[0], n_publish_to[1], n_publish_to[2], n_publish_to[3], n_load_of[0],
         n_load_of[1], n_load_of[2], n_load_of[3], n_sel_changes, n_readback, n_hold_cycles,
         n_hold_drops);
}

static int fail(void) { return -1; }

// Compare the DUT outputs of the current cycle. Returns -1 on a mismatch.
static int compare(int out_valid, const svBitVecVal *out_y, int owner, int pending,
                   const svBitVecVal *active, const svBitVecVal *shadow,
                   const svBitVecVal *staging, const svBitVecVal *preset,
                   int last_src, int commit_count) {
  int16_t y[DM_BT_LANES_MAX];
  int64_t v = -1;
  if (cycle < 1) return 0;

  int valid = dm_bt_ffe_out(model, &v, y);
  if (out_valid != valid) {
    snprintf(message, sizeof(message),
             "cycle %lld: ffe_out.valid expected %d seen %d (vector %lld)",
             (long long)cycle, valid, out_valid, (long long)(cycle - DM_BT_AT_FFE_OUT));
    return fail();
  }
  if (valid) {
    n_valid++;
    for (int p = 0; p < lanes; p++) {
      int seen = sext(get_bits(out_y, 10 * p, 10), 10);
      n_compared++;
      if (seen != y[p]) {
        int16_t set[DM_BT_TAPS];
        int cursor = dm_bt_bank(model, 0, set);
        snprintf(message, sizeof(message),
                 "cycle %lld: ffe_out vector %lld position %d expected %d seen %d "
                 "(model active cursor now %d, last source %d, commits %d)",
                 (long long)cycle, (long long)v, p, y[p], seen, cursor,
                 dm_bt_last_source(model), dm_bt_commit_count(model));
        if (trace) {
          static const char *names[4] = {"active", "shadow", "staging", "preset"};
          const svBitVecVal *banks[4] = {active, shadow, staging, preset};
          for (int b = 0; b < 4; b++) {
            int16_t want[DM_BT_TAPS], got[DM_BT_TAPS];
            int wc = dm_bt_bank(model, b, want), gc;
            unpack_set(banks[b], got, &gc);
            printf("%-8s cursor %2d/%2d:", names[b], wc, gc);
            for (int k = 0; k < DM_BT_TAPS; k++)
              if (want[k] != got[k]) printf(" [%d] %d/%d", k, want[k], got[k]);
            printf("\n");
          }
        }
        return fail();
      }
    }
  }

  if (trace) {
    static int last_model = -1, last_rtl = -1;
    if (last_model != dm_bt_commit_count(model) || last_rtl != (commit_count & 0xFFFF))
      printf("c %lld count model %d src %d | rtl %d src %d pend %d\n", (long long)cycle,
             dm_bt_commit_count(model), dm_bt_last_source(model), commit_count & 0xFFFF,
             last_src, pending);
    last_model = dm_bt_commit_count(model);
    last_rtl = commit_count & 0xFFFF;
  }

  // preset readback, the set a preset load copied, and a dropped host commit
  {
    int16_t got[DM_BT_TAPS];
    int got_cursor, k;
    unpack_set(preset, got, &got_cursor);
    n_readback++;
    if ((k = set_differs(&readback_expect, got, got_cursor)) >= 0) {
      snprintf(message, sizeof(message),
               "cycle %lld: readback of preset %d, %s %d expected %d seen %d", (long long)cycle,
               preset_sel, k < DM_BT_TAPS ? "tap" : "cursor", k,
               k < DM_BT_TAPS ? readback_expect.coef[k] : readback_expect.cursor,
               k < DM_BT_TAPS ? got[k] : got_cursor);
      return fail();
    }
    unpack_set(active, got, &got_cursor);
    if (load_check && (k = set_differs(&load_expect, got, got_cursor)) >= 0) {
      snprintf(message, sizeof(message),
               "cycle %lld: active after a preset load, %s %d expected %d seen %d",
               (long long)cycle, k < DM_BT_TAPS ? "tap" : "cursor", k,
               k < DM_BT_TAPS ? load_expect.coef[k] : load_expect.cursor,
               k < DM_BT_TAPS ? got[k] : got_cursor);
      return fail();
    }
    if (hold_check && (pending || (commit_count & 0xFFFF) != hold_count)) {
      snprintf(message, sizeof(message),
               "cycle %lld: host commit under hold took effect, commits %d to %d, pending %d",
               (long long)cycle, hold_count, commit_count & 0xFFFF, pending);
      return fail();
    }
  }

  if (owner != dm_bt_owner(model)) {
    snprintf(message, sizeof(message), "cycle %lld: owner expected %d seen %d",
             (long long)cycle, dm_bt_owner(model), owner);
    return fail();
  }
  if (pending != dm_bt_pending(model)) {
    snprintf(message, sizeof(message), "cycle %lld: pending expected %d seen %d",
             (long long)cycle, dm_bt_pending(model), pending);
    return fail();
  }

  // bank state once every request has settled
  if (cycle - last_request > QUIET_CYCLES) {
    static const char *names[4] = {"active", "shadow", "staging", "preset"};
    const svBitVecVal *banks[4] = {active, shadow, staging, preset};
    n_quiet_checks++;
    for (int i = 0; i < PRESETS; i++) {
      int16_t want[DM_BT_TAPS];
      int want_cursor = dm_bt_bank(model, DM_BT_BANK_PRESET(i), want);
      int k = set_differs(&ref_preset[i], want, want_cursor);
      if (k >= 0) {
        snprintf(message, sizeof(message),
                 "cycle %lld: preset %d of the model and of the testbench differ at %s %d",
                 (long long)cycle, i, k < DM_BT_TAPS ? "tap" : "cursor", k);
        return fail();
      }
    }
    // the selected preset is checked above, one cycle behind the model's view
    for (int b = 0; b < 3; b++) {
      int16_t want[DM_BT_TAPS], got[DM_BT_TAPS];
      int want_cursor = dm_bt_bank(model, b, want);
      int got_cursor;
      unpack_set(banks[b], got, &got_cursor);
      if (want_cursor != got_cursor) {
        snprintf(message, sizeof(message), "cycle %lld: %s cursor expected %d seen %d",
                 (long long)cycle, names[b], want_cursor, got_cursor);
        return fail();
      }
      for (int k = 0; k < DM_BT_TAPS; k++)
        if (want[k] != got[k]) {
          snprintf(message, sizeof(message), "cycle %lld: %s tap %d expected %d seen %d",
                   (long long)cycle, names[b], k, want[k], got[k]);
          return fail();
        }
    }
    if (pending || last_src != dm_bt_last_source(model) ||
        (commit_count & 0xFFFF) != dm_bt_commit_count(model)) {
      snprintf(message, sizeof(message),
               "cycle %lld: settled commit state expected pending 0 source %d count %d, "
               "seen pending %d source %d count %d",
               (long long)cycle, dm_bt_last_source(model), dm_bt_commit_count(model),
               pending, last_src, commit_count & 0xFFFF);
      return fail();
    }
  }
  return 0;
}

// One cycle: returns 0 to go on, 1 when done, -1 on a mismatch (see message)
int ffe_dpi_cycle(svBit out_valid, const svBitVecVal *out_y, svBit owner, svBit pending,
                  const svBitVecVal *active, const svBitVecVal *shadow,
                  const svBitVecVal *staging, const svBitVecVal *preset, int last_src,
                  int commit_count, svBit *rst_n, svBit *presetn, svBit *s_valid,
                  svBitVecVal *s_sample, svBit *wr_shadow, svBit *wr_staging, int *wr_index,
                  int *wr_data, svBit *commit, svBit *publish, svBit *owner_wr,
                  svBit *owner_req, svBit *adapt_wr, int *adapt_index, int *adapt_data,
                  svBit *adapt_commit, svBit *adapt_en, svBit *seq_preset,
                  svBit *seq_shadow, int *publish_index, int *preset_select, int *seq_index,
                  svBit *seq_hold) {
  cycle++;
  if (cycle >= cycles_total) {
    ffe_dpi_report();
    for (int i = 0; i < PRESETS; i++)
      if (!n_publish_to[i] || !n_load_of[i]) {
        snprintf(message, sizeof(message), "no publish to or no load of preset %d in %lld cycles",
                 i, (long long)cycle);
        return fail();
      }
    if (!n_sel_changes || !n_hold_drops) {
      snprintf(message, sizeof(message), "no readback select change or no commit under hold");
      return fail();
    }
    return 1;
  }

  // resets: both low at the start, then rst_n pulses, some with presetn inside
  int r = 1, pr = 1;
  if (cycle < 4) {
    r = 0;
    pr = 0;
  } else if (cycle >= reset_at && cycle < reset_at + reset_len) {
    r = 0;
    pr = !(preset_reset && cycle > reset_at && cycle < reset_at + reset_len - 1);
    if (cycle == reset_at) n_resets++;
  } else if (cycle == reset_at + reset_len) {
    reset_at = cycle + 1500 + below(2500);
    reset_len = 1 + below(6);
    preset_reset = reset_len >= 4 && below(3) == 0;
  }
  if (!r || !pr) last_request = cycle;

  dm_bt_begin(model, r, pr);
  int status = compare(out_valid, out_y, owner, pending, active, shadow, staging, preset,
                       last_src, commit_count);
  if (status) return status;

  stim_t st;
  decide(&st, r, pending);
  if (!pr) memset(&st, 0, sizeof(st));

  // reference of the preset list, up to the edge ending this cycle
  int16_t staging_now[DM_BT_TAPS];
  int staging_cursor = dm_bt_bank(model, 2, staging_now);
  load_check = st.seq_preset && r;
  load_expect = ref_preset[st.seq_index];
  readback_expect = ref_preset[st.preset_sel];
  hold_check = st.seq_hold && st.commit && !pending && !st.seq_preset && !st.seq_shadow &&
               !st.adapt_commit && r;
  hold_count = commit_count & 0xFFFF;
  if (!pr) {
    preset_list_reset();
    readback_expect = ref_preset[0];
  } else if (st.publish && r) {
    memcpy(ref_preset[st.publish_index].coef, staging_now, sizeof(staging_now));
    ref_preset[st.publish_index].cursor = staging_cursor;
    n_publish_to[st.publish_index]++;
  }
  preset_sel = st.preset_sel;
  if (load_check) n_load_of[st.seq_index]++;
  n_hold_cycles += st.seq_hold;
  n_hold_drops += st.seq_hold && st.commit && r;

  dm_bt_host_index(model, st.publish_index, st.preset_sel);
  dm_bt_seq_port(model, st.seq_index, st.seq_hold);
  dm_bt_host_port(model, st.wr_shadow, st.wr_staging, st.wr_index, st.wr_data, st.commit,
                  st.publish, st.owner_wr, st.owner_req);
  dm_bt_coef_port(model, st.adapt_wr, st.adapt_index, st.adapt_data, st.adapt_commit,
                  adapt_enable, st.seq_preset, st.seq_shadow);
  if (st.wr_shadow || st.wr_staging || st.commit || st.publish || st.owner_wr ||
      st.adapt_wr || st.adapt_commit || st.seq_preset || st.seq_shadow)
    last_request = cycle;
  if (trace && (st.wr_shadow || st.wr_staging || st.commit || st.publish || st.owner_wr ||
                st.adapt_wr || st.adapt_commit || st.seq_preset || st.seq_shadow || !r || !pr))
    printf("t %lld rst %d pre %d own %d pend %d/%d | host sh %d st %d i %d d %d c %d p %d ow %d/%d | "
           "ad wr %d i %d d %d c %d en %d | seq pre %d/%d sh %d hold %d | pub %d sel %d\n",
           (long long)cycle, r, pr, dm_bt_owner(model), dm_bt_pending(model), pending,
           st.wr_shadow, st.wr_staging, st.wr_index, st.wr_data, st.commit, st.publish,
           st.owner_wr, st.owner_req, st.adapt_wr, st.adapt_index, st.adapt_data,
           st.adapt_commit, adapt_enable, st.seq_preset, st.seq_index, st.seq_shadow,
           st.seq_hold, st.publish_index, st.preset_sel);
  n_host_commits += st.commit;
  n_publish += st.publish;
  n_adapt_commits += st.adapt_commit;
  n_seq_preset += st.seq_preset;
  n_seq_shadow += st.seq_shadow;

  // lane vector of this cycle into the model, ingress output of cycle - 4 to the DUT
  int8_t *vec = vectors[cycle & 7];
  make_vector(vec);
  dm_bt_sample(model, vec);

  int8_t c[DM_BT_LANES_MAX];
  int64_t v = cycle - DM_BT_AT_INGRESS;
  int valid = dm_bt_valid_at(model, v, DM_BT_AT_INGRESS) && dm_bt_vector_ingress(model, v, c);
  int words = (lanes * 8 + 31) / 32;
  for (int w = 0; w < words; w++) s_sample[w] = 0;
  if (valid)
    for (int p = 0; p < lanes; p++) s_sample[p >> 2] |= (uint32_t)(uint8_t)c[p] << (8 * (p & 3));
  *s_valid = (svBit)valid;
  dm_bt_end(model, 1);

  *rst_n = (svBit)r;
  *presetn = (svBit)pr;
  *wr_shadow = (svBit)st.wr_shadow;
  *wr_staging = (svBit)st.wr_staging;
  *wr_index = st.wr_index;
  *wr_data = st.wr_data;
  *commit = (svBit)st.commit;
  *publish = (svBit)st.publish;
  *owner_wr = (svBit)st.owner_wr;
  *owner_req = (svBit)st.owner_req;
  *adapt_wr = (svBit)st.adapt_wr;
  *adapt_index = st.adapt_index;
  *adapt_data = st.adapt_data;
  *adapt_commit = (svBit)st.adapt_commit;
  *adapt_en = (svBit)adapt_enable;
  *seq_preset = (svBit)st.seq_preset;
  *seq_shadow = (svBit)st.seq_shadow;
  *publish_index = st.publish_index;
  *preset_select = st.preset_sel;
  *seq_index = st.seq_index;
  *seq_hold = (svBit)st.seq_hold;
  return 0;
}

#ifdef __cplusplus
}
#endif
