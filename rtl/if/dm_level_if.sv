// =============================================================================
// dm_level_if.sv : level table toward the MLSE
// =============================================================================

interface dm_level_if;

  import dm_pkg::*;

  // Entry 4*current + previous holds the expected FFE output, rounded
  logic [LEVEL_ENTRIES-1:0][Y_W-1:0]  table_y;

  modport est(output table_y);
  modport mlse(input table_y);
  modport cdr(input table_y);

endinterface
