// =============================================================================
// dm_mlse_block_front.sv : MLSE block input registers for the lane timing
// =============================================================================

// Stands in for the block in make boundary-timing. It holds every register
// that load enables in the block, with the branch metrics of the first group,
// so the paths from MLSE_CTRL.ENABLE into the block end at the same loads.
// The merge output folds the registers to keep them in the netlist.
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

  typedef logic [ENTRIES-1:0][MLSE_BM_W-1:0] bm_set_t;

  bm_set_t                           front_d  [2];
  bm_set_t                           front_q  [2];
  logic    [MLSE_STEPS-1:2][Y_W-1:0] travel_q;

  // ---- First group ----------------------------------------------------------

  for (genvar j = 0; j < 2; j++) begin : g_front
    dm_mlse_bm #(
        .STATES(STATES)
    ) u_bm (
        .table_y(group_table[0]),
        .shift  (group_shift[0]),
        .y      (window[j]),
        .bm     (front_d[j])
    );
  end

  // ---- Load-enabled registers -----------------------------------------------

  always_ff @(posedge clk) begin
    if (load) begin
      front_q[0] <= front_d[0];
      front_q[1] <= front_d[1];
      travel_q   <= window[MLSE_STEPS-1:2];
    end
  end

  assign sym   = '0;
  assign rel   = '0;
  assign merge = ^{front_q[0], front_q[1], travel_q};

endmodule
