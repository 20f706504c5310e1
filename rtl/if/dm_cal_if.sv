// =============================================================================
// dm_cal_if.sv : TI-ADC calibration corrections and trims
// =============================================================================

interface dm_cal_if;

  import dm_pkg::*;

  logic                             enable;    // corrections come from here
  logic [SLICES-1:0][OFFSET_W-1:0]  offset;
  logic [SLICES-1:0][GAIN_W-1:0]    gain;
  logic [SLICES-1:0][TRIM_W-1:0]    trim;
  logic [SLICES-1:0]                rail;      // ingress output of positions 0 to 31 came from a rail code

  modport cal(output enable, output offset, output gain, output trim, input rail);
  modport unit(input enable, input offset, input gain, input trim);
  modport ingress(input enable, input offset, input gain, input trim, output rail);

endinterface
