// =============================================================================
// dm_mlse_block_stub.sv : empty MLSE block for the shared-logic run
// =============================================================================

// The kept hierarchy holds the inputs as loads, so the windows and settings
// that feed the blocks stay in the netlist.
(* keep_hierarchy *)
module dm_mlse_block
  import dm_pkg::*;
#(
    parameter  int STATES  = MLSE_STATES,
    localparam int ENTRIES = mlse_entries(STATES)
) (
    input  logic                                                clk,
    input  logic                                                load,
    input  logic [  MLSE_STEPS-1:0][          Y_W-1:0]          window,
    input  logic [MLSE_STEPS/2-1:0][      ENTRIES-1:0][Y_W-1:0] group_table,
    input  logic [MLSE_STEPS/2-1:0][ MLSE_SHIFT_W-1:0]          group_shift,
    input  logic [MLSE_STEPS/2-1:0][MLSE_MARGIN_W-1:0]          stage_margin,
    output logic [  MLSE_BLOCK-1:0][        SYM_W-1:0]          sym,
    output logic [  MLSE_BLOCK-1:0]                             rel,
    output logic                                                merge
);

  assign sym   = '0;
  assign rel   = '0;
  assign merge = 1'b0;

endmodule
