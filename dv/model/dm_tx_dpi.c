// =============================================================================
// dm_tx_dpi.c : DPI-C glue for the transmit model and DAC model
// =============================================================================
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "dm_dac.h"
#include "dm_tx_bt.h"

// -----------------------------------------------------------------------------
// Transmit lane model
// -----------------------------------------------------------------------------
// A handle of 0 from dm_tx_dpi_new means a bad width. Every call that takes a
// handle works on that model alone, so several lanes can run side by side.
void *dm_tx_dpi_new(int lanes) { return dm_tx_bt_new(lanes); }

void dm_tx_dpi_cycle(void *handle, int rst_n, int presetn, int tvalid, const svBitVecVal *tdata,
                     int psel, int penable, int pwrite, int paddr, int pwdata, int pstrb,
                     int *tready, svBitVecVal *dac, int *prdata, int *pready, int *pslverr,
                     int *irq) {
  dm_tx_bt_t    *m = handle;
  dm_tx_bt_in_t  in;
  dm_tx_bt_out_t out;

  memset(&in, 0, sizeof(in));
  in.rst_n   = rst_n;
  in.presetn = presetn;
  in.tvalid  = tvalid;
  for (int w = 0; w < DM_TX_BT_TDATA_WORDS; w++) in.tdata[w] = tdata[w];
  in.psel    = psel;
  in.penable = penable;
  in.pwrite  = pwrite;
  in.paddr   = (uint32_t)paddr & 0xFFFu;
  in.pwdata  = (uint32_t)pwdata;
  in.pstrb   = (uint32_t)pstrb & 0xFu;

  dm_tx_bt_cycle(m, &in, &out);

  // Positions at and above lanes read 0, as the narrower lane has no such bits
  *tready  = out.tready;
  *prdata  = (int)out.prdata;
  *pready  = out.pready;
  *pslverr = out.pslverr;
  *irq     = out.irq;
  for (int w = 0; w < 8 * DM_TX_BT_LANES_MAX / 32; w++) {
    uint32_t word = 0;
    for (int b = 0; b < 4; b++) word |= (uint32_t)(uint8_t)out.dac[4 * w + b] << (8 * b);
    dac[w] = word;
  }
}

// y of position pos of the vector that the last dm_tx_dpi_cycle put on dac,
// in quarter DAC codes. It reads 0 while the output is squelched.
int dm_tx_dpi_y(void *handle, int pos) { return dm_tx_bt_y(handle, pos); }

int dm_tx_dpi_valid(void *handle) { return dm_tx_bt_out_valid(handle); }

void dm_tx_dpi_free(void *handle) { dm_tx_bt_free(handle); }

// -----------------------------------------------------------------------------
// DAC model
// -----------------------------------------------------------------------------
typedef struct {
  dm_dac_t dac;
  int      fitted;
  int      table[DM_DAC_POINTS];
} dac_handle_t;

void *dm_dac_dpi_new(double compression, double bow, double random_lsb, int seed) {
  dac_handle_t *h = calloc(1, sizeof(*h));
  if (h) dm_dac_init(&h->dac, compression, bow, random_lsb, (unsigned)seed);
  return h;
}

void *dm_dac_dpi_ideal(void) {
  dac_handle_t *h = calloc(1, sizeof(*h));
  if (h) dm_dac_ideal(&h->dac);
  return h;
}

double dm_dac_dpi_out(void *handle, int code) { return dm_dac_out(&((dac_handle_t *)handle)->dac, code); }

double dm_dac_dpi_static(void *handle, int code) {
  return dm_dac_out_static(&((dac_handle_t *)handle)->dac, code);
}

// The table is fitted on the first call and kept, so a testbench can read
// the 17 entries one by one at no cost.
int dm_dac_dpi_fit(void *handle, int index) {
  dac_handle_t *h = handle;
  if (index < 0 || index >= DM_DAC_POINTS) return 0;
  if (!h->fitted) {
    dm_dac_fit(&h->dac, h->table);
    h->fitted = 1;
  }
  return h->table[index];
}
