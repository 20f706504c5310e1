// =============================================================================
// dm_bt_level.c : level estimator of the bit-true lane model
// =============================================================================
#include "dm_bt_int.h"

#include <string.h>

// -----------------------------------------------------------------------------
// Arithmetic
// -----------------------------------------------------------------------------
static int sat16(int64_t value) {
  if (value > 32767) return 32767;
  if (value < -32768) return -32768;
  return (int)value;
}

static int level_of(int symbol) { return 2 * (symbol & 3) - 3; }

int dm_bt_level_init_entry(int scale, int alpha, int index) {
  int64_t target = 256 * level_of(index >> 2) + (int64_t)alpha * level_of(index & 3);
  return sat16((scale * target + 2) >> 2);
}

int dm_bt_level_init_wide(int scale, int alpha, int beta, int index) {
  int64_t target = 256 * level_of(index >> 4) + (int64_t)alpha * level_of(index >> 2) +
                   (int64_t)beta * level_of(index);
  return sat16((scale * target + 2) >> 2);
}

static int init_entry(const dm_bt_t *m, int scale, int alpha, int beta, int index) {
  if (m->states == 8) return dm_bt_level_init_wide(scale, alpha, beta, index);
  return dm_bt_level_init_entry(scale, alpha, index);
}

int dm_bt_level_round(int entry) {
  int value = (entry + 32) >> 6;
  if (value > 511) return 511;
  if (value < -512) return -512;
  return value;
}

int dm_bt_level_learn(int entry, int y, int step) {
  int64_t target = 64 * (int64_t)y;
  int sign = target > entry ? 1 : target < entry ? -1 : 0;
  return sat16((int64_t)entry + sign * (1 << step));
}

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------
void bt_level_reset(dm_bt_t *m) {
  for (int i = 0; i < m->level_entries; i++) m->level_e[i] = init_entry(m, 64, 0, 0, i);
  m->level_init_armed = 0;
  m->level_init_req = 0;
  m->level_wr.valid = 0;
}

void bt_level_table(const dm_bt_t *m, int16_t *table) {
  for (int i = 0; i < m->level_entries; i++) table[i] = (int16_t)dm_bt_level_round(m->level_e[i]);
}

int dm_bt_level_entry(const dm_bt_t *m, int index) {
  return m->level_e[index & (m->level_entries - 1)];
}

int dm_bt_level_entries(const dm_bt_t *m) { return m->level_entries; }

// Entry reached by a table register, -1 for none. LEVEL_TABLE reaches entries
// 0 to 15 in both builds. LEVEL_WIDE is mapped in both builds, but in the
// four-state build only its first 16 words hold entries.
int bt_level_register(const dm_bt_t *m, uint32_t addr) {
  if (addr >= DM_LEVEL_TABLE(0) && addr < DM_LEVEL_TABLE(DM_LEVEL_ENTRIES))
    return (int)(addr - DM_LEVEL_TABLE(0)) / 4;
  if (addr >= BT_LEVEL_WIDE(0) && addr < BT_LEVEL_WIDE(m->level_entries))
    return (int)(addr - BT_LEVEL_WIDE(0)) / 4;
  return -1;
}

// -----------------------------------------------------------------------------
// Host requests of the current cycle
// -----------------------------------------------------------------------------
// Only bytes 0 and 1 hold state, so a write strobing neither of them is no
// write to the entry and leaves INIT and learning alone.
void bt_level_host_write(dm_bt_t *m, int index, uint32_t wdata, uint32_t strb) {
  if (!(strb & 3)) return;
  m->level_wr.valid = 1;
  m->level_wr.index = index;
  m->level_wr.data = wdata;
  m->level_wr.strb = strb & 3;
}

void bt_level_init_from(dm_bt_t *m, int scale, int alpha, int beta) {
  for (int i = 0; i < m->level_entries; i++)
    m->level_init_next[i] = init_entry(m, scale, alpha, beta, i);
  m->level_init_req = 1;
}

// The sequencer's INIT of the same cycle is issued later and replaces this one
void bt_level_init_request(dm_bt_t *m) {
  int scale = (int)((m->level_init & DM_LEVEL_INIT_SCALE_MASK) >> DM_LEVEL_INIT_SCALE_LSB);
  int alpha = (int)((m->level_init & DM_LEVEL_INIT_ALPHA_MASK) >> DM_LEVEL_INIT_ALPHA_LSB);
  int beta = bt_sext(m->level_init >> BT_BETA_LSB, 8);
  bt_level_init_from(m, scale, alpha, beta);
}

// -----------------------------------------------------------------------------
// Clock edge ending the current cycle
// -----------------------------------------------------------------------------
// The learning update staged at the last edge reads the entry as it is now.
// A host write beats an INIT load, and both beat learning.
void bt_level_edge(dm_bt_t *m, const bt_vec_t *late) {
  int next[BT_LEVEL_ENTRIES_MAX];
  memcpy(next, m->level_e, sizeof(next));

  // learning
  if (m->level_stage.valid) {
    int i = m->level_stage.index;
    next[i] = dm_bt_level_learn(m->level_e[i], m->level_stage.y, m->level_stage.step);
  }

  // INIT, one edge after its request
  if (m->level_init_armed) memcpy(next, m->level_init_values, sizeof(next));
  m->level_init_armed = m->level_init_req;
  if (m->level_init_req) memcpy(m->level_init_values, m->level_init_next, sizeof(next));
  m->level_init_req = 0;

  // host write
  if (m->level_wr.valid) {
    int i = m->level_wr.index;
    uint32_t word = (uint16_t)m->level_e[i];
    if (m->level_wr.strb & 1) word = (word & 0xFF00u) | (m->level_wr.data & 0x00FFu);
    if (m->level_wr.strb & 2) word = (word & 0x00FFu) | (m->level_wr.data & 0xFF00u);
    next[i] = bt_sext(word, DM_LEVEL_TABLE_BITS);
  }
  m->level_wr.valid = 0;
  memcpy(m->level_e, next, sizeof(next));

  // stage one position of the late tap
  m->level_stage.valid = 0;

  // rst_n restarts the position and drops a tap seen in its own cycle, as it
  // clears every data path register at this edge
  if (!m->rst_n) {
    m->level_position = m->first_position;
    return;
  }
  if (!late) return;
  int p = m->level_position;
  int follow = m->loop.active && m->loop.mlse_mode &&
               (m->loop.seen.adapt_ctrl & DM_ADAPT_CTRL_ALPHA_EN);
  if (!(m->level_ctrl_seen & DM_LEVEL_CTRL_FREEZE) || follow) {
    m->level_stage.valid = 1;
    m->level_stage.index = 4 * late->sym[p] + late->sym[p - 1];
    if (m->states == 8) m->level_stage.index = 4 * m->level_stage.index + late->sym[p - 2];
    m->level_stage.y = late->y[p];
    m->level_stage.step = (int)((m->level_ctrl_seen & DM_LEVEL_CTRL_STEP_MASK) >> DM_LEVEL_CTRL_STEP_LSB);

    // each of the 64 entries learns a quarter as often, so the gear raises the step
    if (m->states == 8 && m->loop.gear_now)
      m->level_stage.step = m->level_stage.step + 2 < 7 ? m->level_stage.step + 2 : 7;
  }
  m->level_position = p + 1 < m->lanes ? p + 1 : m->first_position;
}
