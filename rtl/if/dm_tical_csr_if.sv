// =============================================================================
// dm_tical_csr_if.sv : calibration settings and status toward the registers
// =============================================================================

interface dm_tical_csr_if;

  import dm_pkg::*;
  import dm_tical_pkg::*;

  // Settings (unshadowed)
  tical_cfg_t                                   cfg;
  logic       [       SLICES-1:0]               manual;
  logic       [       SLICES-1:0][OFFSET_W-1:0] offset;  // start and manual values
  logic       [       SLICES-1:0][  GAIN_W-1:0] gain;
  logic       [       SLICES-1:0][  TRIM_W-1:0] trim;

  // Status
  logic       [       SLICES-1:0]               saturated;
  logic       [TICAL_LEVEL_W-1:0]               level;
  logic       [      COUNT_W-1:0]               updates;

  modport regs(
      output cfg,
      output manual,
      output offset,
      output gain,
      output trim,
      input saturated,
      input level,
      input updates
  );

  modport tical(
      input cfg,
      input manual,
      input offset,
      input gain,
      input trim,
      output saturated,
      output level,
      output updates
  );

endinterface
