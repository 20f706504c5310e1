// =============================================================================
// dm_bt_regs.c : register file of the bit-true lane model
// =============================================================================
#include "dm_bt_int.h"

#include <string.h>

// -----------------------------------------------------------------------------
// Reset and settings
// -----------------------------------------------------------------------------
void bt_regs_reset(dm_bt_t *m) {
  m->ctrl = DM_CTRL_RESET;
  m->dp_ctrl = DM_DP_CTRL_RESET;
  m->thr[0] = bt_sext(DM_SLICER_THR_LO_RESET, DM_SLICER_THR_BITS);
  m->thr[1] = bt_sext(DM_SLICER_THR_MID_RESET, DM_SLICER_THR_BITS);
  m->thr[2] = bt_sext(DM_SLICER_THR_HI_RESET, DM_SLICER_THR_BITS);
  m->slicer_cfg = DM_SLICER_CFG_RESET;
  m->irq_status = DM_IRQ_STATUS_RESET;
  m->irq_enable = DM_IRQ_ENABLE_RESET;
  m->los_thresh = DM_LOS_THRESH_RESET;
  m->los_time = DM_LOS_TIME_RESET;
  m->prbs_cfg = DM_PRBS_CFG_RESET;
  m->pi_manual = DM_PI_MANUAL_RESET;
  for (int s = 0; s < DM_BT_SLICES; s++) {
    m->slice[s] = DM_INGRESS_SLICE_RESET;
    m->skew[s] = DM_SKEW_TRIM_RESET;
  }
  m->mlse_ctrl = DM_MLSE_CTRL_RESET;
  m->mlse_cfg = DM_MLSE_CFG_RESET;
  m->level_ctrl = DM_LEVEL_CTRL_RESET;
  m->level_init = DM_LEVEL_INIT_RESET;
  m->mlse_clear_req = 0;
  bt_loops_regs_reset(m);
  m->act_mlse_cfg = m->mlse_cfg;
  m->act_dp_ctrl = m->dp_ctrl;
  memcpy(m->act_thr, m->thr, sizeof(m->thr));
  m->act_slicer_cfg = m->slicer_cfg;
  memcpy(m->act_slice, m->slice, sizeof(m->slice));
}

void bt_regs_snapshot(const dm_bt_t *m, bt_cfg_t *cfg) {
  cfg->align = 0;
  for (int s = 0; s < DM_BT_SLICES; s++) {
    uint32_t word = m->act_slice[s];
    if (word & DM_INGRESS_SLICE_ALIGN) cfg->align |= 1u << s;
    cfg->offset[s] = bt_sext(word & DM_INGRESS_SLICE_OFFSET_MASK, 8);
    cfg->gain[s] = (int)((word & DM_INGRESS_SLICE_GAIN_MASK) >> DM_INGRESS_SLICE_GAIN_LSB);
  }
  cfg->precode = (m->act_dp_ctrl & DM_DP_CTRL_PRECODE_EN) != 0;
  cfg->path_mlse = (m->act_dp_ctrl & DM_DP_CTRL_PATH_MLSE) != 0;
  cfg->mlse_margin = (int)((m->act_mlse_cfg & DM_MLSE_CFG_MARGIN_MASK) >> DM_MLSE_CFG_MARGIN_LSB);
  cfg->mlse_shift = (int)((m->act_mlse_cfg & DM_MLSE_CFG_SHIFT_MASK) >> DM_MLSE_CFG_SHIFT_LSB);
  cfg->thr_derived = (m->act_dp_ctrl & DM_DP_CTRL_THR_DERIVED) != 0;
  memcpy(cfg->thr, m->act_thr, sizeof(cfg->thr));
  cfg->scale = (int)((m->act_slicer_cfg & DM_SLICER_CFG_SCALE_MASK) >> DM_SLICER_CFG_SCALE_LSB);
  cfg->margin = (int)((m->act_slicer_cfg & DM_SLICER_CFG_MARGIN_MASK) >> DM_SLICER_CFG_MARGIN_LSB);
  cfg->follow = (m->act_slicer_cfg & DM_SLICER_CFG_FOLLOW) != 0;
  cfg->prbs_en = (m->ctrl & DM_CTRL_PRBS_EN) != 0;
  cfg->burst = (int)(m->prbs_cfg & DM_PRBS_CFG_BURST_MASK);
  cfg->los_low = (int)(m->los_thresh & DM_LOS_THRESH_LOW_MASK);
  cfg->los_high = (int)((m->los_thresh & DM_LOS_THRESH_HIGH_MASK) >> DM_LOS_THRESH_HIGH_LSB);
  cfg->los_win_log2 = (int)(m->los_time & DM_LOS_TIME_WIN_LOG2_MASK);
  cfg->los_assert = (int)((m->los_time & DM_LOS_TIME_ASSERT_COUNT_MASK) >> DM_LOS_TIME_ASSERT_COUNT_LSB);
  cfg->los_release = (int)((m->los_time & DM_LOS_TIME_RELEASE_COUNT_MASK) >> DM_LOS_TIME_RELEASE_COUNT_LSB);
}

// -----------------------------------------------------------------------------
// Decode
// -----------------------------------------------------------------------------
enum { KIND_NONE, KIND_RW, KIND_RO, KIND_WO, KIND_W1C, KIND_UNIT_ABSENT };

// LEVEL_WIDE lies inside the monitor's range but is mapped in both builds,
// with or without the monitor
static int level_wide(uint32_t addr) {
  return addr >= BT_LEVEL_WIDE(0) && addr < BT_LEVEL_WIDE(BT_LEVEL_WIDE_ENTRIES);
}

static int kind_of(uint32_t addr) {
  switch (addr) {
    case DM_ID:             return KIND_RO;
    case DM_CTRL:           return KIND_RW;
    case DM_DP_CTRL:        return KIND_RW;
    case DM_UPDATE:         return KIND_WO;
    case DM_STATUS:         return KIND_RO;
    case DM_IRQ_STATUS:     return KIND_W1C;
    case DM_IRQ_ENABLE:     return KIND_RW;
    case DM_LOS_THRESH:     return KIND_RW;
    case DM_LOS_TIME:       return KIND_RW;
    case DM_SLICER_THR_LO:  return KIND_RW;
    case DM_SLICER_THR_MID: return KIND_RW;
    case DM_SLICER_THR_HI:  return KIND_RW;
    case DM_SLICER_CFG:     return KIND_RW;
    case DM_PRBS_CFG:       return KIND_RW;
    case DM_PRBS_ERRORS:    return KIND_RO;
    case DM_PRBS_BEATS:     return KIND_RO;
    case DM_PRBS_CTRL:      return KIND_WO;
    case DM_OUT_STATUS:     return KIND_RO;
    case DM_OUT_DROPS:      return KIND_RO;
    case DM_OUT_CTRL:       return KIND_WO;
    case DM_PI_MANUAL:      return KIND_RW;
    case DM_COEF_CMD:       return KIND_WO;
    case DM_COEF_STATUS:    return KIND_RO;
    case DM_SHADOW_CURSOR:  return KIND_RW;
    case DM_STAGING_CURSOR: return KIND_RW;
    case DM_ACTIVE_CURSOR:  return KIND_RO;
    case DM_PRESET_CURSOR:  return KIND_RO;
    case DM_PRESET_SEL:     return KIND_RW;
    case DM_MLSE_CTRL:      return KIND_RW;
    case DM_MLSE_CFG:       return KIND_RW;
    case DM_MLSE_MERGES:    return KIND_RO;
    case DM_MLSE_VECTORS:   return KIND_RO;
    case DM_MLSE_CMD:       return KIND_WO;
    case DM_LEVEL_CTRL:     return KIND_RW;
    case DM_LEVEL_INIT:     return KIND_RW;
    case DM_LEVEL_CMD:      return KIND_WO;
    case DM_CDR_CTRL:       return KIND_RW;
    case DM_CDR_GAIN:       return KIND_RW;
    case DM_CDR_OFFSET:     return KIND_RW;
    case DM_CDR_FREQ:       return KIND_RO;
    case DM_CDR_PHASE:      return KIND_RO;
    case DM_ADAPT_CTRL:     return KIND_RW;
    case DM_ADAPT_INIT:     return KIND_RW;
    case DM_ADAPT_TARGET:   return KIND_RO;
    case DM_ADAPT_UPDATES:  return KIND_RO;
    case DM_SEQ_CTRL:       return KIND_RW;
    case DM_SEQ_LOCK:       return KIND_RW;
    case DM_SEQ_FREQ:       return KIND_RW;
    case DM_SEQ_TIME:       return KIND_RW;
    case DM_SEQ_LIMIT:      return KIND_RW;
    case DM_SEQ_STATUS:     return KIND_RO;
    case DM_SEQ_RELOCKS:    return KIND_RO;
    case DM_SEQ_CMD:        return KIND_WO;
    case DM_SEQ_LOCK_TIME:  return KIND_RO;
    case DM_SEQ_RANK:       return KIND_RW;
    case DM_SEQ_EARLY:      return KIND_RW;
    case DM_SEQ_SCORE01:    return KIND_RO;
    case DM_SEQ_SCORE23:    return KIND_RO;
    default:                break;
  }
  if (addr >= DM_LEVEL_TABLE(0) && addr < DM_LEVEL_TABLE(DM_LEVEL_ENTRIES)) return KIND_RW;
  if (level_wide(addr)) return KIND_RW;
  if (addr >= 0x100 && addr < 0x200) return KIND_RW;
  if (addr >= 0x200 && addr < 0x300) return KIND_RW;
  if (addr >= 0x300 && addr < 0x400) return KIND_RO;
  if (addr >= DM_CAL_RANGE_BASE && addr < DM_MON_RANGE_END) return KIND_UNIT_ABSENT;
  return KIND_NONE;
}

static uint32_t byte_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++)
    if (strb >> i & 1) mask |= 0xFFu << (8 * i);
  return mask;
}

static uint32_t merge(uint32_t old, uint32_t wdata, uint32_t strb) {
  uint32_t bm = byte_mask(strb);
  return (old & ~bm) | (wdata & bm);
}

static uint32_t set_word(const bt_set_t *s, int index) {
  if (index == DM_BT_CURSOR_INDEX) return (uint32_t)s->cursor;
  return (uint32_t)(int32_t)s->coef[index];
}

// Registers whose value depends on a latency the specification leaves open
uint32_t bt_img_read(const bt_img_t *img, uint32_t addr, int preset_sel, int *volatile_reg) {
  const bt_set_t *preset = &img->preset[preset_sel & (PRESETS - 1)];
  *volatile_reg = 1;
  switch (addr) {
    case DM_STATUS:        return img->status;
    case DM_IRQ_STATUS:    return img->irq_status;
    case DM_PRBS_ERRORS:   return img->prbs_errors;
    case DM_PRBS_BEATS:    return img->prbs_beats;
    case DM_OUT_STATUS:    return img->occupancy;
    case DM_OUT_DROPS:     return img->out_drops;
    case DM_COEF_STATUS:   return img->coef_status;
    case DM_ACTIVE_CURSOR: return (uint32_t)img->active.cursor;
    case DM_PRESET_CURSOR: return (uint32_t)preset->cursor;
    case DM_CDR_FREQ:      return img->cdr_freq;
    case DM_CDR_PHASE:     return img->cdr_phase;
    case DM_ADAPT_TARGET:  return img->adapt_target;
    case DM_ADAPT_UPDATES: return img->adapt_updates;
    case DM_SEQ_STATUS:    return img->seq_status;
    case DM_SEQ_RELOCKS:   return img->seq_relocks;
    case DM_SEQ_LOCK_TIME: return img->seq_lock_time;
    case DM_SEQ_SCORE01:   return img->seq_score[0];
    case DM_SEQ_SCORE23:   return img->seq_score[1];
    default:               break;
  }
  if (addr >= 0x300 && addr < 0x380) return set_word(&img->active, (int)(addr - 0x300) / 4);
  if (addr >= 0x380 && addr < 0x400) return set_word(preset, (int)(addr - 0x380) / 4);
  *volatile_reg = 0;
  return 0;
}

static uint32_t read_value(const dm_bt_t *m, uint32_t addr) {
  switch (addr) {
    case DM_ID:             return DM_ID_VALUE;
    case DM_CTRL:           return m->ctrl;
    case DM_DP_CTRL:        return m->dp_ctrl & DM_DP_CTRL_MASK;
    case DM_IRQ_ENABLE:     return m->irq_enable;
    case DM_LOS_THRESH:     return m->los_thresh;
    case DM_LOS_TIME:       return m->los_time;
    case DM_SLICER_THR_LO:  return (uint32_t)m->thr[0];
    case DM_SLICER_THR_MID: return (uint32_t)m->thr[1];
    case DM_SLICER_THR_HI:  return (uint32_t)m->thr[2];
    case DM_SLICER_CFG:     return m->slicer_cfg;
    case DM_PRBS_CFG:       return m->prbs_cfg;
    case DM_PI_MANUAL:      return m->pi_manual;
    case DM_SHADOW_CURSOR:  return (uint32_t)m->shadow.cursor;
    case DM_STAGING_CURSOR: return (uint32_t)m->staging.cursor;
    case DM_MLSE_CTRL:      return m->mlse_ctrl | (uint32_t)m->states << BT_MLSE_STATES_LSB;
    case DM_MLSE_CFG:       return m->mlse_cfg;
    case DM_MLSE_MERGES:    return m->mlse_merges;
    case DM_MLSE_VECTORS:   return m->mlse_vectors;
    case DM_LEVEL_CTRL:     return m->level_ctrl;
    case DM_LEVEL_INIT:     return m->level_init;
    case DM_PRESET_SEL:     return (uint32_t)m->preset_sel;
    default:                break;
  }
  int entry = bt_level_register(m, addr);
  if (entry >= 0) return (uint32_t)m->level_e[entry];
  if (level_wide(addr)) return 0;
  if (addr >= DM_LOOP_RANGE_BASE && addr < DM_LOOP_RANGE_END) return bt_loops_read(m, addr);
  if (addr >= 0x100 && addr < 0x180) return m->slice[(addr - 0x100) / 4];
  if (addr >= 0x180 && addr < 0x200) return m->skew[(addr - 0x180) / 4];
  if (addr >= 0x200 && addr < 0x280) return set_word(&m->shadow, (int)(addr - 0x200) / 4);
  if (addr >= 0x280 && addr < 0x300) return set_word(&m->staging, (int)(addr - 0x280) / 4);
  return 0;
}

// Bits whose lag the specification states exactly
static uint32_t exact_bits(uint32_t addr) {
  switch (addr) {
    case DM_STATUS:      return DM_STATUS_LOS | DM_STATUS_PRBS_LOCK;
    case DM_PRBS_ERRORS: return 0xFFFFFFFFu;
    case DM_PRBS_BEATS:  return 0xFFFFFFFFu;

    // loop state in the cycle of the read
    case DM_CDR_FREQ:     return 0xFFFFFFFFu;
    case DM_CDR_PHASE:    return 0xFFFFFFFFu;
    case DM_ADAPT_TARGET: return 0xFFFFFFFFu;
    case DM_SEQ_STATUS:   return 0xFFFFFFFFu;
    case DM_SEQ_SCORE01:  return 0xFFFFFFFFu;
    case DM_SEQ_SCORE23:  return 0xFFFFFFFFu;
    default:             return 0;
  }
}

static int pending_now(const dm_bt_t *m) {
  return (m->img[m->cycle & IMG_MASK].status & DM_STATUS_COMMIT_PENDING) != 0;
}

// -----------------------------------------------------------------------------
// Writes
// -----------------------------------------------------------------------------
static int refuse(dm_bt_t *m) {
  m->irq_events |= DM_IRQ_COEF_REFUSE;
  return 1;
}

// Returns pslverr
static int write_reg(dm_bt_t *m, uint32_t addr, uint32_t wdata, uint32_t strb) {
  uint32_t bm = byte_mask(strb);
  int host = m->owner_eff == 0;

  switch (addr) {
    case DM_CTRL: {
      uint32_t value = merge(m->ctrl, wdata, strb) & DM_CTRL_MASK;
      int change = ((value ^ m->ctrl) & DM_CTRL_COEF_OWNER) != 0;
      if (change && pending_now(m)) return refuse(m);
      m->ctrl = value;
      if (change)
        dm_bt_host_port(m, 0, 0, 0, 0, 0, 0, 1, (value & DM_CTRL_COEF_OWNER) != 0);
      return 0;
    }
    case DM_DP_CTRL:
      m->dp_ctrl = merge(m->dp_ctrl, wdata, strb) & DM_DP_CTRL_MASK;
      return 0;
    case DM_UPDATE:
      if (wdata & bm & DM_UPDATE_APPLY) {
        m->act_dp_ctrl = m->dp_ctrl;
        memcpy(m->act_thr, m->thr, sizeof(m->thr));
        m->act_slicer_cfg = m->slicer_cfg;
        memcpy(m->act_slice, m->slice, sizeof(m->slice));
        m->act_mlse_cfg = m->mlse_cfg;
      }
      return 0;
    case DM_IRQ_STATUS:
      m->irq_clear |= wdata & bm & DM_IRQ_MASK;
      return 0;
    case DM_IRQ_ENABLE:
      m->irq_enable = merge(m->irq_enable, wdata, strb) & DM_IRQ_MASK;
      return 0;
    case DM_LOS_THRESH:
      m->los_thresh = merge(m->los_thresh, wdata, strb) & 0xFFFFu;
      return 0;
    case DM_LOS_TIME:
      m->los_time = merge(m->los_time, wdata, strb) &
                    (DM_LOS_TIME_WIN_LOG2_MASK | DM_LOS_TIME_ASSERT_COUNT_MASK | DM_LOS_TIME_RELEASE_COUNT_MASK);
      return 0;
    case DM_SLICER_THR_LO:
    case DM_SLICER_THR_MID:
    case DM_SLICER_THR_HI: {
      int i = (int)(addr - DM_SLICER_THR_LO) / 4;
      m->thr[i] = bt_sext(merge((uint32_t)m->thr[i], wdata, strb), DM_SLICER_THR_BITS);
      return 0;
    }
    case DM_SLICER_CFG:
      m->slicer_cfg = merge(m->slicer_cfg, wdata, strb) &
                      (DM_SLICER_CFG_SCALE_MASK | DM_SLICER_CFG_MARGIN_MASK | DM_SLICER_CFG_FOLLOW);
      return 0;
    case DM_PRBS_CFG:
      m->prbs_cfg = merge(m->prbs_cfg, wdata, strb) & DM_PRBS_CFG_BURST_MASK;
      return 0;
    case DM_PRBS_CTRL:
      if (wdata & bm & DM_PRBS_CTRL_CLEAR) m->prbs_clear_req = 1;
      return 0;
    case DM_OUT_CTRL:
      if (wdata & bm & DM_OUT_CTRL_CLEAR) m->drop_clear_req = 1;
      return 0;
    case DM_PI_MANUAL:
      m->pi_manual = merge(m->pi_manual, wdata, strb) & DM_PI_MANUAL_CODE_MASK;
      return 0;
    case DM_MLSE_CTRL:
      m->mlse_ctrl = merge(m->mlse_ctrl, wdata, strb) & DM_MLSE_CTRL_MASK;
      return 0;
    case DM_MLSE_CFG:
      m->mlse_cfg = merge(m->mlse_cfg, wdata, strb) & DM_MLSE_CFG_MASK;
      return 0;
    case DM_MLSE_CMD:
      if (wdata & bm & DM_MLSE_CMD_CLEAR) m->mlse_clear_req = 1;
      return 0;
    case DM_LEVEL_CTRL:
      m->level_ctrl = merge(m->level_ctrl, wdata, strb) & DM_LEVEL_CTRL_MASK;
      return 0;
    case DM_LEVEL_INIT:
      m->level_init = merge(m->level_init, wdata, strb) &
                      (DM_LEVEL_INIT_MASK | (m->states == 8 ? BT_BETA_MASK : 0));
      return 0;
    case DM_LEVEL_CMD:
      if (wdata & bm & DM_LEVEL_CMD_INIT) bt_level_init_request(m);
      return 0;
    case DM_COEF_CMD: {
      int commit = (wdata & bm & DM_COEF_CMD_COMMIT) != 0;
      int publish = (wdata & bm & DM_COEF_CMD_PUBLISH) != 0;
      if (!commit && !publish) return 0;
      if (!m->rst_n) return refuse(m);
      if (commit && !host) return refuse(m);
      if (commit && m->seq_hold) return refuse(m);
      m->publish_index = (int)((wdata & DM_COEF_CMD_INDEX_MASK) >> DM_COEF_CMD_INDEX_LSB);
      dm_bt_host_port(m, 0, 0, 0, 0, commit, publish, 0, 0);
      return 0;
    }
    case DM_PRESET_SEL:
      m->preset_sel = (int)(merge((uint32_t)m->preset_sel, wdata, strb) & DM_PRESET_SEL_MASK);
      return 0;
    case DM_SHADOW_CURSOR:
      if (!host) return refuse(m);
      dm_bt_host_port(m, 1, 0, DM_BT_CURSOR_INDEX,
                      (int)(merge((uint32_t)m->shadow.cursor, wdata, strb) & DM_CURSOR_MASK),
                      0, 0, 0, 0);
      return 0;
    case DM_STAGING_CURSOR:
      dm_bt_host_port(m, 0, 1, DM_BT_CURSOR_INDEX,
                      (int)(merge((uint32_t)m->staging.cursor, wdata, strb) & DM_CURSOR_MASK),
                      0, 0, 0, 0);
      return 0;
    default:
      break;
  }
  if ((addr >= DM_LEVEL_TABLE(0) && addr < DM_LEVEL_TABLE(DM_LEVEL_ENTRIES)) || level_wide(addr)) {
    int entry = bt_level_register(m, addr);
    if (entry >= 0) bt_level_host_write(m, entry, wdata, strb);
    return 0;
  }
  if (addr >= 0x100 && addr < 0x180) {
    uint32_t *word = &m->slice[(addr - 0x100) / 4];
    *word = merge(*word, wdata, strb) & DM_INGRESS_SLICE_MASK;
    return 0;
  }
  if (addr >= 0x180 && addr < 0x200) {
    uint32_t *word = &m->skew[(addr - 0x180) / 4];
    *word = merge(*word, wdata, strb) & DM_SKEW_TRIM_MASK;
    return 0;
  }
  if (addr >= 0x200 && addr < 0x280) {
    int i = (int)(addr - 0x200) / 4;
    if (!host) return refuse(m);
    uint32_t value = merge(set_word(&m->shadow, i), wdata, strb) & DM_COEF_MASK;
    dm_bt_host_port(m, 1, 0, i, (int)value, 0, 0, 0, 0);
    return 0;
  }
  if (addr >= 0x280 && addr < 0x300) {
    int i = (int)(addr - 0x280) / 4;
    uint32_t value = merge(set_word(&m->staging, i), wdata, strb) & DM_COEF_MASK;
    dm_bt_host_port(m, 0, 1, i, (int)value, 0, 0, 0, 0);
    return 0;
  }
  if (addr >= DM_LOOP_RANGE_BASE && addr < DM_LOOP_RANGE_END) return bt_loops_write(m, addr, wdata, strb);
  return 1;
}

// -----------------------------------------------------------------------------
// Access
// -----------------------------------------------------------------------------
int dm_bt_apb(dm_bt_t *m, int write, uint32_t addr, uint32_t wdata,
              uint32_t strb, uint32_t *prdata, uint32_t *prdata_mask,
              int *pslverr, int *pslverr_known) {
  uint32_t rdata = 0, mask = 0xFFFFFFFFu;
  int err = 0, known = 1;

  if (!m->presetn) {
    if (prdata) *prdata = 0;
    if (prdata_mask) *prdata_mask = 0;
    if (pslverr) *pslverr = 0;
    if (pslverr_known) *pslverr_known = 0;
    return 0;
  }

  addr &= 0xFFCu;
  strb &= 0xFu;
  if (!level_wide(addr) &&
      (((m->options & DM_BT_OPT_TICAL) &&
        bt_tical_apb(m, write, addr, wdata, strb, &rdata, &mask, &err)) ||
       ((m->options & DM_BT_OPT_MONITOR) &&
        bt_monitor_apb(m, write, addr, wdata, strb, &rdata, &mask, &err)))) {
    if (prdata) *prdata = rdata;
    if (prdata_mask) *prdata_mask = mask;
    if (pslverr) *pslverr = err;
    if (pslverr_known) *pslverr_known = known;
    return 1;
  }
  int kind = kind_of(addr);

  if (kind == KIND_NONE || kind == KIND_UNIT_ABSENT) {
    err = 1;
  } else if (!write) {
    int vol;
    const bt_img_t *now = &m->img[m->cycle & IMG_MASK];
    uint32_t value = bt_img_read(now, addr, m->preset_sel, &vol);
    if (!vol) {
      rdata = kind == KIND_WO ? 0 : read_value(m, addr);
    } else {
      rdata = value;
      for (int i = 1; i <= DM_BT_READ_LAG; i++) {
        const bt_img_t *im = &m->img[(m->cycle - i) & IMG_MASK];
        if (im->cycle != m->cycle - i) break;
        mask &= ~(bt_img_read(im, addr, m->preset_sel, &vol) ^ value);
      }
      mask |= exact_bits(addr);
    }
  } else if (strb == 0) {
    // a write with no strobe changes nothing, even at a read-only address
    err = 0;
  } else if (kind == KIND_RO) {
    err = 1;
  } else {
    err = write_reg(m, addr, wdata, strb);
  }

  if (prdata) *prdata = rdata;
  if (prdata_mask) *prdata_mask = mask;
  if (pslverr) *pslverr = err;
  if (pslverr_known) *pslverr_known = known;
  return 1;
}

int dm_bt_read_ok(const dm_bt_t *m, uint32_t addr, uint32_t seen) {
  addr &= 0xFFCu;
  int ok;
  if (!level_wide(addr)) {
    if ((m->options & DM_BT_OPT_TICAL) && bt_tical_read_ok(m, addr, seen, &ok)) return ok;
    if ((m->options & DM_BT_OPT_MONITOR) && bt_monitor_read_ok(m, addr, seen, &ok)) return ok;
  }
  int kind = kind_of(addr);
  if (kind == KIND_NONE || kind == KIND_UNIT_ABSENT) return seen == 0;
  int vol;
  const bt_img_t *now = &m->img[m->cycle & IMG_MASK];
  uint32_t value = bt_img_read(now, addr, m->preset_sel, &vol);
  if (!vol) return seen == (kind == KIND_WO ? 0 : read_value(m, addr));

  // every bit must match the model in some cycle of the window
  uint32_t matched = ~(value ^ seen);
  for (int i = 1; i <= DM_BT_READ_LAG; i++) {
    const bt_img_t *im = &m->img[(m->cycle - i) & IMG_MASK];
    if (im->cycle != m->cycle - i) break;
    matched |= ~(bt_img_read(im, addr, m->preset_sel, &vol) ^ seen);
  }
  return matched == 0xFFFFFFFFu;
}
