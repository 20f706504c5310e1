// =============================================================================
// dm_dpi.h : C access to the testbench's channel and model
// =============================================================================
#ifndef DM_DPI_H
#define DM_DPI_H

#include "dm_bt.h"
#include "dm_chan.h"

#ifdef __cplusplus
extern "C" {
#endif

// Channel opened by tb_chan_open, NULL before
dm_chan_t *dm_dpi_chan(void);

// Bit-true model opened by tb_bt_open, NULL before
dm_bt_t *dm_dpi_model(void);

// MLSE_STATES of the build (4 or 8), for the model that tb_bt_open creates
// and for one already open that has not run a cycle
void dm_dpi_set_states(int states);

#ifdef __cplusplus
}
#endif

#endif
