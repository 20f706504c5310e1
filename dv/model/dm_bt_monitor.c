// =============================================================================
// dm_bt_monitor.c : lane monitor of the bit-true lane model
// =============================================================================
#include "dm_bt_int.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Sizes and lags
// -----------------------------------------------------------------------------
#define HIST_BINS         256
#define HIST_CLEAR        128
#define HIST_FLUSH        4
#define SNR_LOG2_MIN      4
#define SNR_LOG2_MAX      24
#define SNR_LAG           12        // window end to the result set
#define LATE_LAG          3         // late-tap vector to its counters
#define EVENT_LAG         1         // event input to its counter
#define EARLY_COPY        50        // late tap to its early-tap copy
#define PEND_RING         16
#define PEND_MASK         (PEND_RING - 1)
#define MON_IMG_RING      16
#define MON_IMG_MASK      (MON_IMG_RING - 1)
#define COUNT_RING        32
#define COUNT_MASK        (COUNT_RING - 1)
#define LOOSE_SPAN        (2 * DM_BT_READ_LAG + 1)
#define DB_MAX            32767
#define DB_MIN            (-32768)
#define DB_TOLERANCE      (0.01 * 256.0)

// Event counters whose inputs are timed by the lane wiring, not by the
// monitor, and so are checked against a span of cycles around a snapshot
static const int loose_counter[3] = {DM_BT_MON_MERGES, DM_BT_MON_RELOCKS, DM_BT_MON_LOS_EVENTS};

typedef struct {
  int64_t  cycle;
  int      state;
  int      done;                     // HIST_DATA reads a bin
} mon_img_t;

typedef struct {
  uint32_t hist_cfg;
  uint32_t hist_pos;
  uint32_t snr_cfg;
} mon_regs_t;

typedef struct {
  uint32_t count[DM_BT_MON_COUNTERS];
  uint64_t signal;
  uint64_t error;
  int      db;
  uint32_t windows;
} mon_set_t;

struct bt_monitor {
  mon_regs_t reg;
  mon_regs_t seen;
  uint32_t hist_index;
  int      snapshot_req;
  int      clear_req;
  int      start_req;

  // inputs of the current cycle
  int      scale;
  int      alpha;
  int      beta;
  int      relock;
  int      los_event;
  int      los_prev;

  // histogram
  int      state;
  int      timer;
  uint32_t bins[HIST_BINS];
  int      base;
  int      shift;
  uint64_t remaining;
  int      first;
  int      last;
  int      stride;
  int      position;

  // SNR estimate
  int      snr_position;
  int      snr_log2;
  uint64_t snr_count;
  uint64_t signal_sum;
  uint64_t error_sum;
  int      pend_valid[PEND_RING];
  uint64_t pend_signal[PEND_RING];
  uint64_t pend_error[PEND_RING];
  mon_set_t live;                   // counters and result set

  // counters
  uint64_t incr[PEND_RING][DM_BT_MON_COUNTERS];
  uint32_t count_hist[COUNT_RING][3];
  mon_set_t snap;
  int64_t  snap_cycle;
  int      loose_count;
  uint32_t loose[3][LOOSE_SPAN];

  // HIST_DATA read of this cycle
  int64_t  data_cycle;
  int      data_index;

  mon_img_t img[MON_IMG_RING];
};

// -----------------------------------------------------------------------------
// Kernels
// -----------------------------------------------------------------------------
static int level_of(int symbol) { return 2 * (symbol & 3) - 3; }

int dm_bt_mon_target(int scale, int alpha, int sym, int sym_prev) {
  int64_t z = (int64_t)scale * (256 * level_of(sym) + alpha * level_of(sym_prev));
  return (int)((z + 128) >> 8);
}

int dm_bt_mon_bin(int y, int base, int shift) {
  int bin = (y - base) >> shift;
  return bin < 0 ? 0 : (bin > HIST_BINS - 1 ? HIST_BINS - 1 : bin);
}

// Nominal dB in 1/256 dB, with the fixed values for an empty power
int dm_bt_mon_db(uint64_t signal, uint64_t error) {
  if (!error) return DB_MAX;
  if (!signal) return DB_MIN;
  double db = 2560.0 * log10((double)signal / (double)error);
  if (db >= DB_MAX) return DB_MAX;
  if (db <= DB_MIN) return DB_MIN;
  return (int)floor(db + 0.5);
}

// Whether db is within 0.01 dB of the exact ratio, saturation included
int dm_bt_mon_db_ok(uint64_t signal, uint64_t error, int db) {
  if (!error) return db == DB_MAX;
  if (!signal) return db == DB_MIN;
  double exact = 2560.0 * log10((double)signal / (double)error);
  double lo = ceil(exact - DB_TOLERANCE);
  double hi = floor(exact + DB_TOLERANCE);
  if (lo > DB_MAX) lo = DB_MAX;
  if (hi < DB_MIN) hi = DB_MIN;
  if (hi > DB_MAX) hi = DB_MAX;
  if (lo < DB_MIN) lo = DB_MIN;
  return db >= lo && db <= hi;
}

// -----------------------------------------------------------------------------
// Life cycle
// -----------------------------------------------------------------------------
static void regs_reset(struct bt_monitor *u) {
  u->reg.hist_cfg = DM_HIST_CFG_RESET;
  u->reg.hist_pos = DM_HIST_POS_RESET;
  u->reg.snr_cfg = DM_SNR_CFG_RESET;
}

static void lane_reset(struct bt_monitor *u, int first_position) {
  u->hist_index = 0;
  u->state = DM_HIST_IDLE;
  u->snr_position = first_position;
  u->snr_count = 0;
  u->signal_sum = 0;
  u->error_sum = 0;
  memset(u->pend_valid, 0, sizeof(u->pend_valid));
  memset(&u->live, 0, sizeof(u->live));
  memset(u->incr, 0, sizeof(u->incr));
  memset(&u->snap, 0, sizeof(u->snap));
  u->snap_cycle = -1;
  u->loose_count = 0;
}

void bt_monitor_create(dm_bt_t *m) {
  struct bt_monitor *u = (struct bt_monitor *)calloc(1, sizeof(*u));
  if (!u) abort();
  regs_reset(u);
  u->seen = u->reg;
  lane_reset(u, m->first_position);
  u->los_prev = 1;
  u->data_cycle = -1;
  for (int i = 0; i < MON_IMG_RING; i++) u->img[i].cycle = -1;
  m->monitor = u;
}

// The SNR position of the eight-state build starts at 2
void bt_monitor_restart(dm_bt_t *m) { m->monitor->snr_position = m->first_position; }

void bt_monitor_free(dm_bt_t *m) {
  free(m->monitor);
  m->monitor = NULL;
}

// -----------------------------------------------------------------------------
// Inputs and image of the current cycle
// -----------------------------------------------------------------------------
// The relock input is the first cycle of wait for signal after a relock, and
// the LOS event the first cycle in which STATUS.LOS reads 1.
void bt_monitor_begin(dm_bt_t *m) {
  struct bt_monitor *u = m->monitor;
  u->scale = dm_bt_target_scale(m);
  u->alpha = dm_bt_target_alpha(m);
  u->beta = dm_bt_target_beta(m);
  u->relock = m->loop.relock_irq;
  u->los_event = m->los && !u->los_prev;
  u->los_prev = m->los;

  mon_img_t *im = &u->img[m->cycle & MON_IMG_MASK];
  im->cycle = m->cycle;
  im->state = u->state;
  im->done = u->state == DM_HIST_DONE;

  for (int i = 0; i < 3; i++)
    u->count_hist[m->cycle & COUNT_MASK][i] = u->live.count[loose_counter[i]];
  if (u->snap_cycle >= 0 && m->cycle - u->snap_cycle <= DM_BT_READ_LAG &&
      u->loose_count < LOOSE_SPAN) {
    for (int i = 0; i < 3; i++) u->loose[i][u->loose_count] = u->live.count[loose_counter[i]];
    u->loose_count++;
  }
}

// -----------------------------------------------------------------------------
// Histogram, edge ending the current cycle
// -----------------------------------------------------------------------------
static void hist_start(dm_bt_t *m, struct bt_monitor *u) {
  uint32_t cfg = u->seen.hist_cfg;
  uint32_t pos = u->seen.hist_pos;
  int top = m->lanes - 1;
  u->state = DM_HIST_CLEAR;
  u->timer = 0;
  memset(u->bins, 0, sizeof(u->bins));
  u->base = bt_sext((cfg & DM_HIST_CFG_BASE_MASK) >> DM_HIST_CFG_BASE_LSB, 10);
  u->shift = (int)((cfg & DM_HIST_CFG_SHIFT_MASK) >> DM_HIST_CFG_SHIFT_LSB);
  u->remaining = (uint64_t)1 << ((cfg & DM_HIST_CFG_LOG2_MASK) >> DM_HIST_CFG_LOG2_LSB);
  u->first = (int)((pos & DM_HIST_POS_FIRST_MASK) >> DM_HIST_POS_FIRST_LSB);
  u->last = (int)((pos & DM_HIST_POS_LAST_MASK) >> DM_HIST_POS_LAST_LSB);
  u->stride = (int)((pos & DM_HIST_POS_STRIDE_MASK) >> DM_HIST_POS_STRIDE_LSB);
  if (u->first > top) u->first = top;
  if (u->last > top) u->last = top;
  u->position = u->first;
}

static void hist_edge(dm_bt_t *m, struct bt_monitor *u, const bt_vec_t *early) {
  if (u->start_req) {
    hist_start(m, u);
    return;
  }
  switch (u->state) {
    case DM_HIST_CLEAR:
      if (++u->timer == HIST_CLEAR) u->state = DM_HIST_COLLECT;
      break;
    case DM_HIST_COLLECT:
      if (!early) break;
      u->bins[dm_bt_mon_bin(early->y[u->position], u->base, u->shift)]++;
      u->position = u->position + u->stride > u->last ? u->first : u->position + u->stride;
      if (--u->remaining == 0) {
        u->state = DM_HIST_FLUSH;
        u->timer = 0;
      }
      break;
    case DM_HIST_FLUSH:
      if (++u->timer == HIST_FLUSH) u->state = DM_HIST_DONE;
      break;
    default:
      break;
  }
}

// -----------------------------------------------------------------------------
// SNR estimate, edge ending the current cycle
// -----------------------------------------------------------------------------
static void snr_edge(dm_bt_t *m, struct bt_monitor *u, const bt_vec_t *late) {
  int slot = (int)(m->cycle & PEND_MASK);
  if (u->pend_valid[slot]) {
    u->live.signal = u->pend_signal[slot];
    u->live.error = u->pend_error[slot];
    u->live.db = dm_bt_mon_db(u->live.signal, u->live.error);
    u->live.windows = (u->live.windows + 1) & 0xFFFFu;
    u->pend_valid[slot] = 0;
  }
  if (!late) return;

  if (u->snr_count == 0) {
    int log2 = (int)((u->seen.snr_cfg & DM_SNR_CFG_LOG2_MASK) >> DM_SNR_CFG_LOG2_LSB);
    u->snr_log2 = log2 < SNR_LOG2_MIN ? SNR_LOG2_MIN : (log2 > SNR_LOG2_MAX ? SNR_LOG2_MAX : log2);
  }
  int p = u->snr_position;
  int target = m->states == 8 ? dm_bt_adapt_target_beta(u->scale, u->alpha, u->beta, late->sym[p],
                                                        late->sym[p - 1], late->sym[p - 2])
                              : dm_bt_mon_target(u->scale, u->alpha, late->sym[p], late->sym[p - 1]);
  int64_t error = late->y[p] - target;
  u->signal_sum += (uint64_t)((int64_t)target * target);
  u->error_sum += (uint64_t)(error * error);
  u->snr_position = p + 1 < m->lanes ? p + 1 : m->first_position;
  if (++u->snr_count < ((uint64_t)1 << u->snr_log2)) return;

  int due = (int)((m->cycle + SNR_LAG) & PEND_MASK);
  u->pend_valid[due] = 1;
  u->pend_signal[due] = u->signal_sum;
  u->pend_error[due] = u->error_sum;
  u->signal_sum = 0;
  u->error_sum = 0;
  u->snr_count = 0;
}

// -----------------------------------------------------------------------------
// Counters, edge ending the current cycle
// -----------------------------------------------------------------------------
static void count_late(dm_bt_t *m, struct bt_monitor *u, const bt_vec_t *late) {
  uint64_t *add = u->incr[(m->cycle + LATE_LAG) & PEND_MASK];
  int lanes = m->lanes;
  add[DM_BT_MON_VECTORS]++;
  for (int p = 0; p < lanes; p++) add[DM_BT_MON_LOW_REL] += late->rel[p] == 0;

  // the early-tap copy is the same vector, seen 50 cycles ago
  int64_t v = late->number;
  int seen = late->mlse && bt_valid_at(m, v, DM_BT_AT_EARLY_TAP) &&
             bt_valid_at(m, v + DM_BT_AT_EARLY_TAP, EARLY_COPY);
  if (seen) {
    add[DM_BT_MON_MLSE_VECTORS]++;
    for (int p = 0; p < lanes; p++) add[DM_BT_MON_DISAGREE] += late->sym[p] != late->slicer_sym[p];
  }
}

static void count_events(dm_bt_t *m, struct bt_monitor *u) {
  uint64_t *add = u->incr[(m->cycle + EVENT_LAG) & PEND_MASK];
  int merges = 0;
  if (dm_bt_vector_mlse(m, m->cycle - DM_BT_AT_MLSE_OUT, NULL, NULL, &merges))
    add[DM_BT_MON_MERGES] += (uint64_t)merges;
  add[DM_BT_MON_RELOCKS] += u->relock != 0;
  add[DM_BT_MON_LOS_EVENTS] += u->los_event != 0;
}

static void take_snapshot(dm_bt_t *m, struct bt_monitor *u) {
  u->snap = u->live;
  u->snap_cycle = m->cycle;
  u->loose_count = 0;
  for (int64_t c = m->cycle - DM_BT_READ_LAG; c <= m->cycle; c++) {
    if (c < 0) continue;
    for (int i = 0; i < 3; i++) u->loose[i][u->loose_count] = u->count_hist[c & COUNT_MASK][i];
    u->loose_count++;
  }
}

void bt_monitor_edge(dm_bt_t *m) {
  struct bt_monitor *u = m->monitor;

  if (!m->rst_n) {
    lane_reset(u, m->first_position);
    u->snapshot_req = u->clear_req = u->start_req = 0;
    return;
  }

  const bt_vec_t *early = bt_point(m, DM_BT_AT_EARLY_TAP);
  const bt_vec_t *late = bt_point(m, DM_BT_AT_LATE_TAP);

  // the snapshot takes the counters and the result set of this cycle
  if (u->snapshot_req) take_snapshot(m, u);

  uint64_t *add = u->incr[m->cycle & PEND_MASK];
  for (int i = 0; i < DM_BT_MON_COUNTERS; i++) {
    uint64_t sum = u->clear_req ? 0 : u->live.count[i] + add[i];
    u->live.count[i] = sum > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)sum;
    add[i] = 0;
  }
  snr_edge(m, u, late);
  if (late) count_late(m, u, late);
  count_events(m, u);
  hist_edge(m, u, early);

  u->snapshot_req = u->clear_req = u->start_req = 0;
}

void bt_monitor_after(dm_bt_t *m) {
  struct bt_monitor *u = m->monitor;
  if (!m->presetn) regs_reset(u);
  u->seen = u->reg;
}

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
static uint32_t byte_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++)
    if (strb >> i & 1) mask |= 0xFFu << (8 * i);
  return mask;
}

static uint32_t merge(uint32_t old, uint32_t wdata, uint32_t strb, uint32_t mask) {
  uint32_t bytes = byte_mask(strb);
  return ((old & ~bytes) | (wdata & bytes)) & mask;
}

// 0xA50 and 0xA54 are reserved words between the two counter runs
static int snap_index(uint32_t addr) {
  if (addr < DM_MON_VECTORS || addr > DM_SNR_RESULT) return -1;
  if (addr <= DM_MON_DISAGREE) return (int)(addr - DM_MON_VECTORS) / 4;
  if (addr < DM_MON_MERGES) return -1;
  return DM_BT_MON_MERGES + (int)(addr - DM_MON_MERGES) / 4;
}

static uint32_t snap_word(const mon_set_t *s, int index) {
  if (index < DM_BT_MON_COUNTERS) return s->count[index];
  switch (index - DM_BT_MON_COUNTERS) {
    case 0:  return (uint32_t)s->signal;
    case 1:  return (uint32_t)(s->signal >> 32) & 0xFFFFu;
    case 2:  return (uint32_t)s->error;
    case 3:  return (uint32_t)(s->error >> 32) & 0xFFFFu;
    default: return (uint32_t)(s->db & 0xFFFF) | s->windows << 16;
  }
}

static int loose_of(int index) {
  for (int i = 0; i < 3; i++)
    if (loose_counter[i] == index) return i;
  return -1;
}

// Returns 1 when the access hits the monitor range
int bt_monitor_apb(dm_bt_t *m, int write, uint32_t addr, uint32_t wdata, uint32_t strb,
                   uint32_t *rdata, uint32_t *rmask, int *err) {
  struct bt_monitor *u = m->monitor;
  if (addr < DM_MON_RANGE_BASE || addr >= DM_MON_RANGE_END) return 0;
  *rdata = 0;
  *rmask = 0xFFFFFFFFu;
  *err = 0;

  int index = snap_index(addr);
  int read_only = addr == DM_HIST_STATUS || addr == DM_HIST_DATA || index >= 0;
  int mapped = read_only || addr == DM_MON_CMD || addr == DM_HIST_CFG || addr == DM_HIST_POS ||
               addr == DM_HIST_INDEX || addr == DM_SNR_CFG;
  if (!mapped) {
    *err = 1;
    return 1;
  }

  if (!write) {
    switch (addr) {
      case DM_HIST_CFG:   *rdata = u->reg.hist_cfg; break;
      case DM_HIST_POS:   *rdata = u->reg.hist_pos; break;
      case DM_SNR_CFG:    *rdata = u->reg.snr_cfg; break;
      case DM_HIST_INDEX: *rdata = u->hist_index; break;
      case DM_HIST_STATUS:
      case DM_HIST_DATA: {
        const mon_img_t *now = &u->img[m->cycle & MON_IMG_MASK];
        int data = addr == DM_HIST_DATA;
        *rdata = data ? (now->done ? u->bins[u->hist_index] : 0) : (uint32_t)now->state;
        for (int i = 1; i <= DM_BT_READ_LAG; i++) {
          const mon_img_t *im = &u->img[(m->cycle - i) & MON_IMG_MASK];
          if (im->cycle != m->cycle - i) break;
          if (data ? im->done != now->done : im->state != now->state) *rmask = 0;
        }
        if (data) {
          u->data_cycle = m->cycle;
          u->data_index = (int)u->hist_index;
          u->hist_index = (u->hist_index + 1) & (HIST_BINS - 1);
        }
        break;
      }
      default:
        if (index < 0) break;
        *rdata = snap_word(&u->snap, index);
        if (loose_of(index) >= 0) *rmask = 0;
        if (addr == DM_SNR_RESULT) *rmask = 0xFFFF0000u;
        break;
    }
    return 1;
  }

  if (!strb) return 1;
  if (read_only) {
    *err = 1;
    return 1;
  }
  uint32_t bytes = byte_mask(strb);
  switch (addr) {
    case DM_MON_CMD:
      if (wdata & bytes & DM_MON_CMD_SNAPSHOT) u->snapshot_req = 1;
      if (wdata & bytes & DM_MON_CMD_CLEAR) u->clear_req = 1;
      if (wdata & bytes & DM_MON_CMD_HIST_START) u->start_req = 1;
      break;
    case DM_HIST_CFG:   u->reg.hist_cfg = merge(u->reg.hist_cfg, wdata, strb, DM_HIST_CFG_MASK); break;
    case DM_HIST_POS:   u->reg.hist_pos = merge(u->reg.hist_pos, wdata, strb, DM_HIST_POS_MASK); break;
    case DM_SNR_CFG:    u->reg.snr_cfg = merge(u->reg.snr_cfg, wdata, strb, DM_SNR_CFG_MASK); break;
    case DM_HIST_INDEX: u->hist_index = merge(u->hist_index, wdata, strb, DM_HIST_INDEX_BIN_MASK); break;
    default:            break;
  }
  return 1;
}

// Tolerant check of the read seen in this cycle, after bt_monitor_apb
int bt_monitor_read_ok(const dm_bt_t *m, uint32_t addr, uint32_t seen, int *ok) {
  const struct bt_monitor *u = m->monitor;
  int index = snap_index(addr);
  if (addr < DM_MON_RANGE_BASE || addr >= DM_MON_RANGE_END) return 0;

  if (addr == DM_HIST_STATUS || addr == DM_HIST_DATA) {
    int data = addr == DM_HIST_DATA;
    uint32_t bin = data && u->data_cycle == m->cycle ? u->bins[u->data_index] : 0;
    *ok = 0;
    for (int i = 0; i <= DM_BT_READ_LAG; i++) {
      const mon_img_t *im = &u->img[(m->cycle - i) & MON_IMG_MASK];
      if (im->cycle != m->cycle - i) break;
      uint32_t value = data ? (im->done ? bin : 0) : (uint32_t)im->state;
      if (value == seen) *ok = 1;
    }
    return 1;
  }
  if (index < 0) {
    uint32_t value = 0;
    if (addr == DM_HIST_CFG) value = u->reg.hist_cfg;
    else if (addr == DM_HIST_POS) value = u->reg.hist_pos;
    else if (addr == DM_SNR_CFG) value = u->reg.snr_cfg;
    else if (addr == DM_HIST_INDEX) value = u->hist_index;
    *ok = seen == value;
    return 1;
  }

  // event counters: any value within the span around the snapshot
  int loose = loose_of(index);
  if (loose >= 0) {
    *ok = seen == u->snap.count[index];
    for (int i = 0; i < u->loose_count; i++) *ok |= seen == u->loose[loose][i];
    return 1;
  }

  // the dB value within its tolerance of the captured powers
  if (addr == DM_SNR_RESULT) {
    int db = bt_sext(seen & 0xFFFFu, 16);
    int empty = !u->snap.windows && !u->snap.signal && !u->snap.error;
    *ok = (seen >> 16) == u->snap.windows &&
          (empty ? db == u->snap.db : dm_bt_mon_db_ok(u->snap.signal, u->snap.error, db));
    return 1;
  }
  *ok = seen == snap_word(&u->snap, index);
  return 1;
}

// -----------------------------------------------------------------------------
// Queries
// -----------------------------------------------------------------------------
uint32_t dm_bt_mon_counter(const dm_bt_t *m, int index) {
  if (index < 0 || index >= DM_BT_MON_COUNTERS) return 0;
  return m->monitor->live.count[index];
}

uint32_t dm_bt_mon_snapshot(const dm_bt_t *m, int index) {
  if (index < 0 || index >= DM_BT_MON_COUNTERS) return 0;
  return m->monitor->snap.count[index];
}

int dm_bt_mon_snr_db(const dm_bt_t *m) { return m->monitor->live.db; }

uint64_t dm_bt_mon_snr_signal(const dm_bt_t *m) { return m->monitor->live.signal; }

uint64_t dm_bt_mon_snr_error(const dm_bt_t *m) { return m->monitor->live.error; }

uint32_t dm_bt_mon_snr_windows(const dm_bt_t *m) { return m->monitor->live.windows; }

uint32_t dm_bt_mon_hist(const dm_bt_t *m, int bin) { return m->monitor->bins[bin & (HIST_BINS - 1)]; }

int dm_bt_mon_hist_state(const dm_bt_t *m) { return m->monitor->state; }

// -----------------------------------------------------------------------------
// Testbench deposit
// -----------------------------------------------------------------------------
// Sets a live counter as it is in the cycle about to run, the same moment at
// which the testbench deposits into the design's counter.
void dm_bt_mon_deposit(dm_bt_t *m, int index, uint32_t value) {
  if (index < 0 || index >= DM_BT_MON_COUNTERS) return;
  m->monitor->live.count[index] = value;
}
