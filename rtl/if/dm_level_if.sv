// =============================================================================
// dm_level_if.sv : level table toward the MLSE
// =============================================================================

interface dm_level_if #(
    parameter int ENTRIES = dm_pkg::LEVEL_ENTRIES
);

  import dm_pkg::*;

  // Entry 4*current + previous (16 entries) or 16*current + 4*previous +
  // one before (64 entries) holds the expected FFE output, rounded
  logic [ENTRIES-1:0][Y_W-1:0]  table_y;

  modport est(output table_y);
  modport mlse(input table_y);
  modport cdr(input table_y);

endinterface
