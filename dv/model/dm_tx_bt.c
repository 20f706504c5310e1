// =============================================================================
// dm_tx_bt.c : bit-true transaction model of the transmit lane
// =============================================================================
#include "dm_tx_bt.h"

#include <stdlib.h>
#include <string.h>

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
#define RING            32
#define ID_VALUE        0x444D5401u
#define SEED_RESET      0x7FFFFFFFu
#define PATTERN_RESET   0xE4E4E4E4u
#define COEF_BITS       9
#define CODE_BITS       9

#define IRQ_UNDERFLOW   0x1
#define IRQ_FFE_DONE    0x2
#define IRQ_PD_DONE     0x4
#define IRQ_MASK        0x7

typedef struct {
  int     has_vector;
  uint8_t symbol[DM_TX_BT_LANES_MAX];
  uint8_t bits[DM_TX_BT_LANES_MAX];
  int16_t y[DM_TX_BT_LANES_MAX];
  int8_t  code[DM_TX_BT_LANES_MAX];
} slot_t;

struct dm_tx_bt {
  int     lanes;
  int64_t cycle;

  // Registers
  int      lane_en;
  int      shadow_source, shadow_precode;
  int      source, precode;
  int      irq_status, irq_enable;
  uint32_t underflows;
  uint32_t prbs_seed;
  uint32_t pattern[2];
  int64_t  ffe_commit, pd_commit;   // cycle of the pending commit, -1 for none
  int      shadow_cursor, active_cursor;
  int      shadow_coef[DM_TX_BT_TAPS], active_coef[DM_TX_BT_TAPS];
  int      shadow_pd[DM_TX_BT_PD_POINTS], active_pd[DM_TX_BT_PD_POINTS];
  int      running;
  int      started;
  int      switch_pending;
  int      underflow_pending;

  // Encoder state
  int      carry;
  int      prbs_active;
  uint32_t prbs_state;

  // Pipeline
  uint8_t run[RING];
  slot_t  slot[RING];

  // Output flip-flops
  int     irq;
  int     dac_valid;
  int64_t dac_slot;
  int8_t  dac[DM_TX_BT_LANES_MAX];
};

// -----------------------------------------------------------------------------
// Arithmetic helpers
// -----------------------------------------------------------------------------
static int shift_right(int value, int bits) {
  return value >= 0 ? value >> bits : -((-value + (1 << bits) - 1) >> bits);
}

static int saturate(int value, int bits) {
  int high = (1 << (bits - 1)) - 1;
  int low  = -(1 << (bits - 1));
  return value > high ? high : value < low ? low : value;
}

static int sign_extend(uint32_t value, int bits) {
  uint32_t sign = 1u << (bits - 1);
  value &= (sign << 1) - 1;
  return (int)(value ^ sign) - (int)sign;
}

static uint32_t strobe_mask(uint32_t pstrb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if ((pstrb >> b) & 1u) mask |= 0xFFu << (8 * b);
  return mask;
}

static uint32_t merge(uint32_t old, uint32_t data, uint32_t mask) {
  return (old & ~mask) | (data & mask);
}

// -----------------------------------------------------------------------------
// Symbol coding
// -----------------------------------------------------------------------------
int dm_tx_bt_gray(int bits) {
  static const int level[4] = {0, 1, 3, 2};
  return level[bits & 3];
}

int dm_tx_bt_precode(int symbol, int previous) { return (symbol - previous) & 3; }

int dm_tx_bt_predist(const int *table, int y) {
  int index = (y + 512) >> 6;
  int frac  = (y + 512) & 63;
  int step  = table[index + 1] - table[index];
  return saturate(table[index] + shift_right(step * frac + 32, 6), 8);
}

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------
static void regs_reset(dm_tx_bt_t *m) {
  m->lane_en = 0;
  m->shadow_source = m->shadow_precode = 0;
  m->source = m->precode = 0;
  m->irq_status = m->irq_enable = 0;
  m->underflows = 0;
  m->prbs_seed = SEED_RESET;
  m->pattern[0] = m->pattern[1] = PATTERN_RESET;
  m->ffe_commit = m->pd_commit = -1;
  m->shadow_cursor = m->active_cursor = 0;
  for (int k = 0; k < DM_TX_BT_TAPS; k++) m->shadow_coef[k] = m->active_coef[k] = k == 0 ? 128 : 0;
  for (int i = 0; i < DM_TX_BT_PD_POINTS; i++) m->shadow_pd[i] = m->active_pd[i] = -128 + 16 * i;
  m->started = 0;
  m->switch_pending = 0;
  m->underflow_pending = 0;
}

dm_tx_bt_t *dm_tx_bt_new(int lanes) {
  if (lanes < 32 || lanes > DM_TX_BT_LANES_MAX || lanes % 32 != 0) return NULL;
  dm_tx_bt_t *m = calloc(1, sizeof(*m));
  if (!m) return NULL;
  m->lanes = lanes;
  m->dac_slot = -1;
  regs_reset(m);
  return m;
}

void dm_tx_bt_free(dm_tx_bt_t *m) { free(m); }

int dm_tx_bt_lanes(const dm_tx_bt_t *m) { return m->lanes; }

int64_t dm_tx_bt_cycles(const dm_tx_bt_t *m) { return m->cycle; }

// -----------------------------------------------------------------------------
// Register map
// -----------------------------------------------------------------------------
enum { KIND_NONE, KIND_RW, KIND_RO, KIND_WO, KIND_W1C };

static int kind_of(uint32_t addr) {
  if (addr >= DM_TX_REG_FFE_SHADOW_COEF && addr < DM_TX_REG_FFE_SHADOW_COEF + 4 * DM_TX_BT_TAPS) return KIND_RW;
  if (addr >= DM_TX_REG_FFE_ACTIVE_COEF && addr < DM_TX_REG_FFE_ACTIVE_COEF + 4 * DM_TX_BT_TAPS) return KIND_RO;
  if (addr >= DM_TX_REG_PD_SHADOW && addr < DM_TX_REG_PD_SHADOW + 4 * DM_TX_BT_PD_POINTS) return KIND_RW;
  if (addr >= DM_TX_REG_PD_ACTIVE && addr < DM_TX_REG_PD_ACTIVE + 4 * DM_TX_BT_PD_POINTS) return KIND_RO;
  switch (addr) {
    case DM_TX_REG_ID:                return KIND_RO;
    case DM_TX_REG_CTRL:              return KIND_RW;
    case DM_TX_REG_ENC_CTRL:          return KIND_RW;
    case DM_TX_REG_UPDATE:            return KIND_WO;
    case DM_TX_REG_STATUS:            return KIND_RO;
    case DM_TX_REG_IRQ_STATUS:        return KIND_W1C;
    case DM_TX_REG_IRQ_ENABLE:        return KIND_RW;
    case DM_TX_REG_INFO:              return KIND_RO;
    case DM_TX_REG_UNDERFLOWS:        return KIND_RO;
    case DM_TX_REG_UNDERFLOW_CTRL:    return KIND_WO;
    case DM_TX_REG_PRBS_SEED:         return KIND_RW;
    case DM_TX_REG_PATTERN_LO:        return KIND_RW;
    case DM_TX_REG_PATTERN_HI:        return KIND_RW;
    case DM_TX_REG_COMMIT:            return KIND_WO;
    case DM_TX_REG_COMMIT_STATUS:     return KIND_RO;
    case DM_TX_REG_FFE_SHADOW_CURSOR: return KIND_RW;
    case DM_TX_REG_FFE_ACTIVE_CURSOR: return KIND_RO;
    default:                          return KIND_NONE;
  }
}

static uint32_t signed_field(int value, int bits) { return (uint32_t)sign_extend((uint32_t)value, bits); }

static uint32_t read_reg(const dm_tx_bt_t *m, uint32_t addr) {
  if (addr >= DM_TX_REG_FFE_SHADOW_COEF && addr < DM_TX_REG_FFE_SHADOW_COEF + 4 * DM_TX_BT_TAPS)
    return signed_field(m->shadow_coef[(addr - DM_TX_REG_FFE_SHADOW_COEF) / 4], COEF_BITS);
  if (addr >= DM_TX_REG_FFE_ACTIVE_COEF && addr < DM_TX_REG_FFE_ACTIVE_COEF + 4 * DM_TX_BT_TAPS)
    return signed_field(m->active_coef[(addr - DM_TX_REG_FFE_ACTIVE_COEF) / 4], COEF_BITS);
  if (addr >= DM_TX_REG_PD_SHADOW && addr < DM_TX_REG_PD_SHADOW + 4 * DM_TX_BT_PD_POINTS)
    return signed_field(m->shadow_pd[(addr - DM_TX_REG_PD_SHADOW) / 4], CODE_BITS);
  if (addr >= DM_TX_REG_PD_ACTIVE && addr < DM_TX_REG_PD_ACTIVE + 4 * DM_TX_BT_PD_POINTS)
    return signed_field(m->active_pd[(addr - DM_TX_REG_PD_ACTIVE) / 4], CODE_BITS);

  switch (addr) {
    case DM_TX_REG_ID:                return ID_VALUE;
    case DM_TX_REG_CTRL:              return (uint32_t)m->lane_en;
    case DM_TX_REG_ENC_CTRL:          return (uint32_t)(m->shadow_source | m->shadow_precode << 4);
    case DM_TX_REG_STATUS:
      return (uint32_t)(m->running | m->started << 1 | m->source << 4 | m->precode << 8);
    case DM_TX_REG_IRQ_STATUS:        return (uint32_t)m->irq_status;
    case DM_TX_REG_IRQ_ENABLE:        return (uint32_t)m->irq_enable;
    case DM_TX_REG_INFO:              return (uint32_t)(m->lanes | DM_TX_BT_LATENCY << 16);
    case DM_TX_REG_UNDERFLOWS:        return m->underflows;
    case DM_TX_REG_PRBS_SEED:         return m->prbs_seed;
    case DM_TX_REG_PATTERN_LO:        return m->pattern[0];
    case DM_TX_REG_PATTERN_HI:        return m->pattern[1];
    case DM_TX_REG_COMMIT_STATUS:     return (uint32_t)((m->ffe_commit >= 0) | (m->pd_commit >= 0) << 1);
    case DM_TX_REG_FFE_SHADOW_CURSOR: return (uint32_t)m->shadow_cursor;
    case DM_TX_REG_FFE_ACTIVE_CURSOR: return (uint32_t)m->active_cursor;
    default:                          return 0;
  }
}

uint32_t dm_tx_bt_peek(const dm_tx_bt_t *m, uint32_t addr) { return read_reg(m, addr & 0xFFCu); }

// -----------------------------------------------------------------------------
// APB write
// -----------------------------------------------------------------------------
// Register changes of a write, applied at the end of the cycle
typedef struct {
  int      ctrl, enc_ctrl, apply, irq_clear, irq_enable, underflow_clear;
  int      seed, pattern_lo, pattern_hi, commit_ffe, commit_pd;
  int      cursor, coef, pd;
  int      index;
  uint32_t value;
} write_t;

// Returns 1 when the write is refused
static int decode_write(const dm_tx_bt_t *m, uint32_t addr, uint32_t data, uint32_t pstrb,
                        int rst_n, write_t *w) {
  uint32_t mask = strobe_mask(pstrb);
  int      kind = kind_of(addr);
  int      ffe_pending = m->ffe_commit >= 0;
  int      pd_pending  = m->pd_commit >= 0;

  memset(w, 0, sizeof(*w));
  if (kind == KIND_NONE || kind == KIND_RO) return 1;

  // Shadow banks
  if (addr == DM_TX_REG_FFE_SHADOW_CURSOR ||
      (addr >= DM_TX_REG_FFE_SHADOW_COEF && addr < DM_TX_REG_FFE_SHADOW_COEF + 4 * DM_TX_BT_TAPS)) {
    if (ffe_pending && mask) return 1;
    if (addr == DM_TX_REG_FFE_SHADOW_CURSOR) {
      w->cursor = 1;
      w->value  = merge((uint32_t)m->shadow_cursor, data, mask) & 7u;
    } else {
      w->coef  = 1;
      w->index = (int)(addr - DM_TX_REG_FFE_SHADOW_COEF) / 4;
      w->value = merge((uint32_t)m->shadow_coef[w->index], data, mask);
    }
    return 0;
  }
  if (addr >= DM_TX_REG_PD_SHADOW && addr < DM_TX_REG_PD_SHADOW + 4 * DM_TX_BT_PD_POINTS) {
    if (pd_pending && mask) return 1;
    w->pd    = 1;
    w->index = (int)(addr - DM_TX_REG_PD_SHADOW) / 4;
    w->value = merge((uint32_t)m->shadow_pd[w->index], data, mask);
    return 0;
  }

  switch (addr) {
    case DM_TX_REG_CTRL:
      w->ctrl  = 1;
      w->value = merge((uint32_t)m->lane_en, data, mask) & 1u;
      return 0;

    case DM_TX_REG_ENC_CTRL:
      w->enc_ctrl = 1;
      w->value    = merge((uint32_t)(m->shadow_source | m->shadow_precode << 4), data, mask) & 0x13u;
      return (w->value & 3u) == 3u;

    case DM_TX_REG_UPDATE:
      w->apply = (data & mask & 1u) != 0;
      return 0;

    case DM_TX_REG_IRQ_STATUS:
      w->irq_clear = (int)(data & mask & IRQ_MASK);
      return 0;

    case DM_TX_REG_IRQ_ENABLE:
      w->irq_enable = 1;
      w->value      = merge((uint32_t)m->irq_enable, data, mask) & IRQ_MASK;
      return 0;

    case DM_TX_REG_UNDERFLOW_CTRL:
      w->underflow_clear = (data & mask & 1u) != 0;
      return 0;

    case DM_TX_REG_PRBS_SEED:
      w->seed  = 1;
      w->value = merge(m->prbs_seed, data, mask) & 0x7FFFFFFFu;
      return w->value == 0;

    case DM_TX_REG_PATTERN_LO:
    case DM_TX_REG_PATTERN_HI:
      w->pattern_lo = addr == DM_TX_REG_PATTERN_LO;
      w->pattern_hi = addr == DM_TX_REG_PATTERN_HI;
      w->value      = merge(m->pattern[w->pattern_hi], data, mask);
      return 0;

    case DM_TX_REG_COMMIT:
      w->commit_ffe = (data & mask & 1u) != 0;
      w->commit_pd  = (data & mask & 2u) != 0;
      if (!w->commit_ffe && !w->commit_pd) return 0;
      if (!rst_n) return 1;
      return (w->commit_ffe && ffe_pending) || (w->commit_pd && pd_pending);

    default:
      return 0;
  }
}

static void apply_write(dm_tx_bt_t *m, const write_t *w) {
  if (w->ctrl) m->lane_en = (int)w->value;
  if (w->enc_ctrl) {
    m->shadow_source  = (int)(w->value & 3u);
    m->shadow_precode = (int)((w->value >> 4) & 1u);
  }
  if (w->apply) {
    if (m->source != DM_TX_BT_SOURCE_STREAM && m->shadow_source == DM_TX_BT_SOURCE_STREAM) m->switch_pending = 1;
    m->source  = m->shadow_source;
    m->precode = m->shadow_precode;
  }
  if (w->irq_enable) m->irq_enable = (int)w->value;
  if (w->seed) m->prbs_seed = w->value;
  if (w->pattern_lo) m->pattern[0] = w->value;
  if (w->pattern_hi) m->pattern[1] = w->value;
  if (w->commit_ffe) m->ffe_commit = m->cycle;
  if (w->commit_pd) m->pd_commit = m->cycle;
  if (w->cursor) m->shadow_cursor = (int)w->value;
  if (w->coef) m->shadow_coef[w->index] = sign_extend(w->value, COEF_BITS);
  if (w->pd) m->shadow_pd[w->index] = sign_extend(w->value, CODE_BITS);
}

// -----------------------------------------------------------------------------
// Slot sources
// -----------------------------------------------------------------------------
static int vector_bit(const uint32_t *bits, int i) { return (bits[i >> 5] >> (i & 31)) & 1; }

static void prbs_vector(dm_tx_bt_t *m, uint32_t *bits) {
  for (int i = 0; i < 2 * m->lanes; i++) {
    uint32_t next = (m->prbs_state ^ (m->prbs_state >> 3)) & 1u;
    m->prbs_state = (m->prbs_state >> 1) | (next << 30);
    if (next) bits[i >> 5] |= 1u << (i & 31);
  }
}

static void pattern_vector(const dm_tx_bt_t *m, uint32_t *bits) {
  for (int w = 0; w < 2 * m->lanes / 32; w++) bits[w] = m->pattern[w & 1];
}

// Builds slot c from this cycle's inputs. Returns 1 on an underflow.
static int encode_slot(dm_tx_bt_t *m, const dm_tx_bt_in_t *in, int run, slot_t *slot) {
  uint32_t bits[DM_TX_BT_TDATA_WORDS] = {0};
  int      underflow = 0;
  int      started   = m->started && !m->switch_pending;

  slot->has_vector = 0;
  if (!run) {
    m->carry       = 0;
    m->prbs_active = 0;
    m->started     = 0;
    return 0;
  }

  // Source select
  switch (m->source) {
    case DM_TX_BT_SOURCE_STREAM:
      if (in->tvalid) {
        memcpy(bits, in->tdata, sizeof(bits));
        slot->has_vector = 1;
        started          = 1;
      } else if (started) {
        pattern_vector(m, bits);
        slot->has_vector = 1;
        underflow        = 1;
      }
      break;
    case DM_TX_BT_SOURCE_PRBS:
      if (!m->prbs_active) m->prbs_state = m->prbs_seed;
      prbs_vector(m, bits);
      slot->has_vector = 1;
      break;
    default:
      pattern_vector(m, bits);
      slot->has_vector = 1;
      break;
  }
  m->prbs_active = m->source == DM_TX_BT_SOURCE_PRBS;
  m->started     = started;

  // Gray encode and precoding
  if (slot->has_vector) {
    for (int p = 0; p < m->lanes; p++) {
      int pair   = vector_bit(bits, 2 * p + 1) << 1 | vector_bit(bits, 2 * p);
      int symbol = dm_tx_bt_gray(pair);
      slot->bits[p] = (uint8_t)pair;
      if (m->precode) symbol = dm_tx_bt_precode(symbol, m->carry);
      slot->symbol[p] = (uint8_t)symbol;
      m->carry        = symbol;
    }
  }
  return underflow;
}

// -----------------------------------------------------------------------------
// FFE and predistortion
// -----------------------------------------------------------------------------
static int slot_level(const slot_t *slot, int p) {
  return slot->has_vector ? 2 * slot->symbol[p] - 3 : 0;
}

static void ffe_slot(const dm_tx_bt_t *m, const slot_t *before, slot_t *slot, const slot_t *after) {
  int lanes = m->lanes;
  int level[3 * DM_TX_BT_LANES_MAX];

  for (int p = 0; p < lanes; p++) {
    level[p]             = slot_level(before, p);
    level[lanes + p]     = slot_level(slot, p);
    level[2 * lanes + p] = slot_level(after, p);
  }
  for (int p = 0; p < lanes; p++) {
    int n   = lanes + p + m->active_cursor;
    int sum = 0;
    for (int k = 0; k < DM_TX_BT_TAPS; k++) sum += m->active_coef[k] * level[n - k];
    slot->y[p] = (int16_t)saturate(shift_right(sum + 1, 1), 10);
  }
}

static void predist_slot(const dm_tx_bt_t *m, slot_t *slot) {
  for (int p = 0; p < m->lanes; p++) slot->code[p] = (int8_t)dm_tx_bt_predist(m->active_pd, slot->y[p]);
}

// -----------------------------------------------------------------------------
// Cycle
// -----------------------------------------------------------------------------
static slot_t *slot_at(dm_tx_bt_t *m, int64_t v) { return &m->slot[(v % RING + RING) % RING]; }

static int slot_valid(const dm_tx_bt_t *m, int64_t v) {
  if (v < 0) return 0;
  for (int64_t c = v; c < v + DM_TX_BT_LATENCY; c++)
    if (!m->run[c % RING]) return 0;
  return m->slot[v % RING].has_vector;
}

void dm_tx_bt_cycle(dm_tx_bt_t *m, const dm_tx_bt_in_t *in, dm_tx_bt_out_t *out) {
  int64_t c   = m->cycle;
  int     run = m->lane_en && in->rst_n && in->presetn;

  // Outputs of the cycle
  memset(out, 0, sizeof(*out));
  memcpy(out->dac, m->dac, sizeof(out->dac));
  out->irq    = m->irq;
  out->tready = run;
  out->pready = in->presetn != 0;

  // APB access
  write_t write;
  int     write_ok = 0;
  memset(&write, 0, sizeof(write));
  if (in->psel && in->penable && in->presetn) {
    uint32_t addr = in->paddr & 0xFFCu;
    if (in->pwrite) {
      out->pslverr = decode_write(m, addr, in->pwdata, in->pstrb & 0xFu, in->rst_n, &write);
      write_ok     = !out->pslverr;
    } else if (kind_of(addr) == KIND_NONE) {
      out->pslverr = 1;
    } else {
      out->prdata = read_reg(m, addr);
    }
  }

  // Data path: encode slot c, FFE of slot c - 6, predistortion of slot c - 10
  m->run[c % RING] = (uint8_t)run;
  int underflow = encode_slot(m, in, run, slot_at(m, c));
  if (c >= DM_TX_BT_FFE_LAG)
    ffe_slot(m, slot_at(m, c - DM_TX_BT_FFE_LAG - 1), slot_at(m, c - DM_TX_BT_FFE_LAG),
             slot_at(m, c - DM_TX_BT_FFE_LAG + 1));
  if (c >= DM_TX_BT_PD_LAG) predist_slot(m, slot_at(m, c - DM_TX_BT_PD_LAG));

  // Output register, slot c - 13 in the next cycle
  int64_t next_slot = c + 1 - DM_TX_BT_LATENCY;
  m->dac_valid = slot_valid(m, next_slot);
  m->dac_slot  = next_slot;
  if (m->dac_valid) memcpy(m->dac, slot_at(m, next_slot)->code, sizeof(m->dac));
  else memset(m->dac, 0, sizeof(m->dac));

  // Interrupt flip-flop, from the register values of this cycle
  m->irq = in->presetn && (m->irq_status & m->irq_enable) != 0;

  // Events of this cycle
  int events = 0;
  int clear  = write_ok && write.underflow_clear;
  if (m->underflow_pending) {
    events |= IRQ_UNDERFLOW;
    m->underflows = clear ? 1 : m->underflows == UINT32_MAX ? UINT32_MAX : m->underflows + 1;
  } else if (clear) {
    m->underflows = 0;
  }
  m->underflow_pending = underflow;

  // Commit copies, early on the first cycle of rst_n low
  if (m->ffe_commit >= 0 && (c == m->ffe_commit + DM_TX_BT_FFE_LAG || !in->rst_n)) {
    m->active_cursor = m->shadow_cursor;
    memcpy(m->active_coef, m->shadow_coef, sizeof(m->active_coef));
    m->ffe_commit = -1;
    events |= IRQ_FFE_DONE;
  }
  if (m->pd_commit >= 0 && (c == m->pd_commit + DM_TX_BT_PD_LAG || !in->rst_n)) {
    memcpy(m->active_pd, m->shadow_pd, sizeof(m->active_pd));
    m->pd_commit = -1;
    events |= IRQ_PD_DONE;
  }

  // Register writes and status
  m->switch_pending = 0;
  if (write_ok) apply_write(m, &write);
  m->irq_status = (m->irq_status & ~(write_ok ? write.irq_clear : 0)) | events;
  m->running    = run;

  if (!in->presetn) {
    regs_reset(m);
    m->irq = 0;
  }
  m->cycle++;
}

// -----------------------------------------------------------------------------
// Scoreboard access
// -----------------------------------------------------------------------------
int dm_tx_bt_out_valid(const dm_tx_bt_t *m) { return m->cycle > 0 && slot_valid(m, m->cycle - 1 - DM_TX_BT_LATENCY); }

int64_t dm_tx_bt_out_slot(const dm_tx_bt_t *m) { return m->cycle - 1 - DM_TX_BT_LATENCY; }

int dm_tx_bt_y(const dm_tx_bt_t *m, int pos) {
  if (!dm_tx_bt_out_valid(m) || pos < 0 || pos >= m->lanes) return 0;
  return m->slot[(m->cycle - 1 - DM_TX_BT_LATENCY) % RING].y[pos];
}

int dm_tx_bt_symbol(const dm_tx_bt_t *m, int pos) {
  if (!dm_tx_bt_out_valid(m) || pos < 0 || pos >= m->lanes) return -1;
  return m->slot[(m->cycle - 1 - DM_TX_BT_LATENCY) % RING].symbol[pos];
}

int dm_tx_bt_bits(const dm_tx_bt_t *m, int pos) {
  if (!dm_tx_bt_out_valid(m) || pos < 0 || pos >= m->lanes) return -1;
  return m->slot[(m->cycle - 1 - DM_TX_BT_LATENCY) % RING].bits[pos];
}
