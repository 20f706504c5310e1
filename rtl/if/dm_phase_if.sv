// =============================================================================
// dm_phase_if.sv : clock recovery phase code toward the port register
// =============================================================================

interface dm_phase_if;

  import dm_pkg::*;

  logic             enable;  // code comes from the loop
  logic [PI_W-1:0]  code;

  modport cdr(output enable, output code);
  modport unit(input enable, input code);

endinterface
