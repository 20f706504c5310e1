// =============================================================================
// dm_phase_if.sv : clock recovery phase code toward the port register
// =============================================================================

interface dm_phase_if;

  import dm_pkg::*;

  logic                   enable;     // code comes from the loop
  logic [PI_W-1:0]        code;
  logic                   prop_valid; // an update was made at this edge
  logic [CDR_PROP_W-1:0]  prop;       // its P, limited, 2**-12 code

  modport cdr(output enable, output code, output prop_valid, output prop);
  modport unit(input enable, input code);
  modport seq(input prop_valid, input prop);

endinterface
