// =============================================================================
// tb_presets_dpi.c : reset values of the preset list for the lane tests
// =============================================================================
#include "svdpi.h"

#include "dm_presets.h"

#ifdef __cplusplus
extern "C" {
#endif

// Tap 0 to 31, or the cursor at entry 32
int tb_preset_reset_value(int index, int entry) {
  if (index < 0 || index >= DM_PRESETS || entry < 0 || entry > 32) return 0;
  return dm_preset_reset[index][entry];
}

int tb_preset_count(void) { return DM_PRESETS; }

#ifdef __cplusplus
}
#endif
