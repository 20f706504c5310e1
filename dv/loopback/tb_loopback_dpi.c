// =============================================================================
// tb_loopback_dpi.c : DAC output into the channel for the loopback
// =============================================================================
#include <stdint.h>

#include "svdpi.h"

#include "dm_chan.h"
#include "dm_dac.h"
#include "dm_dpi.h"
#include "dm_tx_bt.h"

#ifdef __cplusplus
extern "C" {
#endif

// Code 48 (level +3 through the reset FFE set) is three level units
#define LSB_PER_LEVEL  16.0

static dm_dac_t   dac;
static int        table[DM_DAC_POINTS];
static double     nominal[4];
static dm_chan_t *external_chan;

// -----------------------------------------------------------------------------
// DAC
// -----------------------------------------------------------------------------
int tb_lb_dac_open(int nonlinear) {
  if (nonlinear) dm_dac_init(&dac, DM_DAC_COMPRESSION, DM_DAC_BOW, DM_DAC_RANDOM_LSB, DM_DAC_SEED);
  else dm_dac_ideal(&dac);
  dm_dac_fit(&dac, table);
  return 0;
}

int tb_lb_dac_fit(int index) { return index >= 0 && index < DM_DAC_POINTS ? table[index] : 0; }

// -----------------------------------------------------------------------------
// Channel
// -----------------------------------------------------------------------------
// The nominal level of each symbol is the static DAC output for the code the
// lane sends with the reset FFE set, through the fitted table or the identity.
// lead vectors of silence go first, so the pulse of the channel can reach
// ahead of the vector that the transmit lane has just put out.
int tb_lb_chan_external(int predist, int lead) {
  dm_chan_t *c = dm_dpi_chan();
  int        identity[DM_DAC_POINTS];
  double     mean = 0.0;

  for (int i = 0; i < DM_DAC_POINTS; i++) identity[i] = -128 + 16 * i;
  for (int i = 0; i < 4; i++) {
    int code   = dm_tx_bt_predist(predist ? table : identity, 64 * (2 * i - 3));
    nominal[i] = dm_dac_out_static(&dac, code) / LSB_PER_LEVEL;
    mean += 0.25 * nominal[i];
  }
  if (!c || dm_chan_set_external(c, nominal) != 0) return -1;
  external_chan = c;
  for (int n = 0; n < lead * dm_chan_lanes(c); n++) dm_chan_push_level(c, mean, 0, 0);
  return 0;
}

// The design of the receive lane sees the programmed transmit FFE as a
// filter in front of the pulse, tap 128 being unity
int tb_lb_tx_filter(int cursor, const int *taps) {
  double filter[DM_CHAN_FILTER_TAPS];
  for (int k = 0; k < DM_CHAN_FILTER_TAPS; k++) filter[k] = taps[k] / 128.0;
  return dm_chan_set_design_filter(dm_dpi_chan(), filter, DM_CHAN_FILTER_TAPS, cursor);
}

double tb_lb_level(int index) { return nominal[index & 3]; }

double tb_lb_snr(void) { return dm_dpi_chan() ? dm_chan_get_snr_db(dm_dpi_chan()) : 0.0; }

long long tb_lb_starved(void) { return external_chan ? dm_chan_external_starved(external_chan) : 0; }

// One DAC vector of the lane into the channel. The symbols and bits come from
// the transmit model, which the testbench compares with the lane every cycle.
void tb_lb_push(void *handle, const svBitVecVal *dac_code) {
  const dm_tx_bt_t *tx = (const dm_tx_bt_t *)handle;
  dm_chan_t        *c  = dm_dpi_chan();
  if (!c || c != external_chan) return;
  for (int p = 0; p < dm_chan_lanes(c); p++) {
    int8_t code   = (int8_t)((dac_code[p >> 2] >> (8 * (p & 3))) & 0xFFu);
    int    symbol = dm_tx_bt_symbol(tx, p);
    int    bits   = dm_tx_bt_bits(tx, p);
    dm_chan_push_level(c, dm_dac_out(&dac, code) / LSB_PER_LEVEL, symbol < 0 ? 0 : symbol,
                       bits < 0 ? 0 : bits);
  }
}

#ifdef __cplusplus
}
#endif
