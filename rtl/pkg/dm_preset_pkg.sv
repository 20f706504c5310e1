// =============================================================================
// dm_preset_pkg.sv : reset values of the FFE preset list
// =============================================================================
// Written by dv/model/gen_presets.c (make presets). Do not edit by hand.

package dm_preset_pkg;
  import dm_pkg::*;

  function automatic coef_set_t preset_set(input logic [CURSOR_W-1:0] cursor, input int taps[TAPS]);
    coef_set_t set;
    set.cursor = cursor;
    for (int k = 0; k < TAPS; k++) begin
      set.coef[k] = COEF_W'(taps[k]);
    end
    return set;
  endfunction

  // Gaussian low-pass bandwidth in baud, widest first
  localparam int TAPS_0[TAPS] = '{  // 0.370 baud
         0,    0,    0,    0,    0,    0,    1,  -13,  138,  -13,    1,    0,    0,    0,    0,    0,
         0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0
  };

  localparam int TAPS_1[TAPS] = '{  // 0.296 baud
         0,    0,    0,    0,    0,   -1,    5,  -29,  165,  -29,    5,   -1,    0,    0,    0,    0,
         0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0
  };

  localparam int TAPS_2[TAPS] = '{  // 0.237 baud
         0,    0,    0,    0,    1,   -3,   15,  -61,  216,  -61,   15,   -3,    1,    0,    0,    0,
         0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0
  };

  localparam int TAPS_3[TAPS] = '{  // 0.189 baud
         0,    1,   -1,    3,   -3,   -1,   28, -116,  313, -116,   28,   -1,   -3,    3,   -1,    1,
         0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0,    0
  };

  localparam coef_set_t PRESET_RESET[PRESETS] = '{
      preset_set(8, TAPS_0),
      preset_set(8, TAPS_1),
      preset_set(8, TAPS_2),
      preset_set(8, TAPS_3)
  };

endpackage
