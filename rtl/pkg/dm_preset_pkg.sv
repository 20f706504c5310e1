// =============================================================================
// dm_preset_pkg.sv : reset values of the FFE preset list
// =============================================================================

package dm_preset_pkg;
  import dm_pkg::*;

  function automatic coef_set_t preset_set(input int cursor, input int taps[TAPS]);
    coef_set_t set;
    set.cursor = CURSOR_W'(cursor);
    for (int k = 0; k < TAPS; k++) begin
      set.coef[k] = COEF_W'(taps[k]);
    end
    return set;
  endfunction

  localparam int BASE_TAPS[TAPS] = '{
      0, 0, 0, 0, 0, 0, 2, -18, 150, -22, 3, -1, 0, 0, 0, 0,
      0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0
  };

  localparam coef_set_t PRESET_RESET[PRESETS] = '{
      preset_set(8, BASE_TAPS),
      preset_set(8, BASE_TAPS),
      preset_set(8, BASE_TAPS),
      preset_set(8, BASE_TAPS)
  };

endpackage
