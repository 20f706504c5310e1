// =============================================================================
// tb_mon_dpi.c : model monitor access for the monitor lane tests
// =============================================================================
#include <stddef.h>
#include <stdint.h>

#include "svdpi.h"

#include "dm_bt.h"
#include "dm_dpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// Defined in dm_bt_monitor.c, kept out of dm_bt.h on purpose
void dm_bt_mon_deposit(dm_bt_t *m, int index, uint32_t value);

// -----------------------------------------------------------------------------
// Model monitor, current cycle
// -----------------------------------------------------------------------------
unsigned tb_mon_model_bin(int bin) {
  dm_bt_t *m = dm_dpi_model();
  return m ? dm_bt_mon_hist(m, bin) : 0u;
}

// Merge events of the vector on mlse_out in the cycle the model last ran
int tb_mon_model_merges(void) {
  dm_bt_t *m = dm_dpi_model();
  int      merges = 0;
  if (!m) return 0;
  if (!dm_bt_vector_mlse(m, dm_bt_cycle(m) - DM_BT_AT_MLSE_OUT, NULL, NULL, &merges)) return 0;
  return merges;
}

// -----------------------------------------------------------------------------
// Deposit
// -----------------------------------------------------------------------------
void tb_mon_model_deposit(int index, unsigned value) {
  dm_bt_t *m = dm_dpi_model();
  if (m) dm_bt_mon_deposit(m, index, value);
}

#ifdef __cplusplus
}
#endif
