// =============================================================================
// tb_chan_loops.c : channel clock offset and phase for loop tests
// =============================================================================
#include <math.h>

#include "svdpi.h"

#include "dm_chan.h"
#include "dm_dpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// -----------------------------------------------------------------------------
// Settings of the open channel
// -----------------------------------------------------------------------------
// The channel keeps its settings private, so they are remembered here
// together with the channel they were made on. A channel opened later starts
// from zero again.
static const dm_chan_t *set_on;
static double           set_ppm;
static double           set_phase;

static void follow_channel(void) {
  if (set_on == dm_dpi_chan()) return;
  set_on    = dm_dpi_chan();
  set_ppm   = 0.0;
  set_phase = 0.0;
}

void tb_loops_set_ppm(double ppm) {
  follow_channel();
  set_ppm = ppm;
  dm_chan_set_ppm(dm_dpi_chan(), ppm);
}

void tb_loops_set_phase(double ui) {
  follow_channel();
  set_phase = ui;
  dm_chan_set_phase_offset(dm_dpi_chan(), ui);
}

// -----------------------------------------------------------------------------
// Sampling instant of the next vector
// -----------------------------------------------------------------------------
// Same sum as dm_chan_symbol_offset, before its rounding, in UI
double tb_loops_symbol_phase(void) {
  const dm_chan_t *chan = dm_dpi_chan();
  if (!chan) return 0.0;
  follow_channel();
  double n = (double)dm_chan_vector_count(chan) * dm_chan_lanes(chan);
  return n * set_ppm * 1e-6 + dm_chan_phase_ui(chan) + set_phase;
}

#ifdef __cplusplus
}
#endif
