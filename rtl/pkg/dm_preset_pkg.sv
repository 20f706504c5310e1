// =============================================================================
// dm_preset_pkg.sv : reset values of the FFE preset list
// =============================================================================
// Written by dv/model/gen_presets.c (make presets). Do not edit by hand.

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

  // Gaussian low-pass bandwidth in baud, widest first
  localparam int TAPS_0[TAPS] = '{  // 0.43 baud
         0,    0,    0,    0,    0,    0,    0,   -7,  128,   -7,    0,    0,    0,    0,    0,    0,
         0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0
  };

  localparam int TAPS_1[TAPS] = '{  // 0.33 baud
         0,    0,    0,    0,    0,    0,    3,  -20,  150,  -20,    3,    0,    0,    0,    0,    0,
         0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0
  };

  localparam int TAPS_2[TAPS] = '{  // 0.26 baud
         0,    0,    0,    0,    0,   -2,   10,  -45,  190,  -45,   10,   -2,    0,    0,    0,    0,
         0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0
  };

  localparam int TAPS_3[TAPS] = '{  // 0.20 baud
         0,    0,   -1,    1,   -1,   -4,   27, -102,  285, -102,   27,   -4,   -1,    1,   -1,    0,
         0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0
  };

  localparam coef_set_t PRESET_RESET[PRESETS] = '{
      preset_set(8, TAPS_0),
      preset_set(8, TAPS_1),
      preset_set(8, TAPS_2),
      preset_set(8, TAPS_3)
  };

endpackage
