// =============================================================================
// dm_regs_apb.sv : APB4 decode, write strobes, errors and refusals
// =============================================================================

module dm_regs_apb
  import dm_pkg::*;
  import dm_regs_pkg::*;
(
    input  logic                              clk,
    input  logic                              presetn,
    input  logic                              psel,
    input  logic                              penable,
    input  logic                              pwrite,
    input  logic     [        APB_ADDR_W-1:0] paddr,
    input  logic     [        APB_DATA_W-1:0] pwdata,
    input  logic     [        APB_STRB_W-1:0] pstrb,
    input  logic                              owner_adapt,
    input  logic                              commit_pending,
    input  logic                              seq_hold,
    input  logic                              lane_reset,
    input  logic                              owner_written,
    output logic                              pready,
    output logic                              pslverr,
    output reg_sel_t                          select,
    output logic     [           SLICE_W-1:0] index,
    output logic     [LEVEL_WIDE_INDEX_W-1:0] entry,
    output reg_sel_t                          write,
    output logic     [        APB_DATA_W-1:0] write_mask,
    output logic                              refused
);

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  // The decode is registered in the setup phase to keep paddr off the read
  // path. It needs no reset, because every access phase follows a cycle that
  // carried the same address.
  reg_sel_t select_d;

  // Byte lanes within a word are ignored
  logic     unused_byte_address;
  assign unused_byte_address = ^paddr[WORD_LSB-1:0];

  for (genvar r = 0; r < REG_COUNT; r++) begin : g_decode
    localparam logic [APB_ADDR_W-1:0] BASE = reg_address(reg_e'(r));
    localparam int MATCH_LSB = WORD_LSB + reg_index_w(reg_e'(r));
    assign select_d[r] = paddr[APB_ADDR_W-1:MATCH_LSB] == BASE[APB_ADDR_W-1:MATCH_LSB];
  end

  // The level table entry is decoded here too, from LEVEL_TABLE (entries 0 to
  // 15) or LEVEL_WIDE (all 64), so the write index toward the estimator leaves
  // the register file from a flip-flop.
  logic [LEVEL_WIDE_INDEX_W-1:0] entry_d;

  assign entry_d = select_d[REG_LEVEL_WIDE] ? paddr[WORD_LSB+:LEVEL_WIDE_INDEX_W] :
                                              LEVEL_WIDE_INDEX_W'(paddr[WORD_LSB+:LEVEL_INDEX_W]);

  always_ff @(posedge clk) begin
    select <= select_d;
    index  <= paddr[BLOCK_LSB-1:WORD_LSB];
    entry  <= entry_d;
  end

  // ---------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------
  logic access;
  logic write_access;
  logic unmapped;
  logic read_only;

  assign pready       = presetn;
  assign access       = psel & penable & presetn;
  assign write_access = access & pwrite & (|pstrb);
  assign unmapped     = ~|select;
  assign read_only    = |(select & READ_ONLY);

  for (genvar b = 0; b < APB_STRB_W; b++) begin : g_mask
    assign write_mask[8*b+:8] = {8{pstrb[b]}};
  end

  // ---------------------------------------------------------------------------
  // Refusals
  // ---------------------------------------------------------------------------
  logic shadow_write;
  logic commit_request;
  logic publish_request;
  logic owner_change;
  logic refuse;

  assign shadow_write = select[REG_SHADOW_COEF] | select[REG_SHADOW_CURSOR];
  assign commit_request = select[REG_COEF_CMD] & pstrb[0] & pwdata[CMD_COMMIT];
  assign publish_request = select[REG_COEF_CMD] & pstrb[0] & pwdata[CMD_PUBLISH];
  assign owner_change = select[REG_CTRL] & pstrb[1] & (pwdata[CTRL_COEF_OWNER] != owner_written);

  assign refuse = (shadow_write & owner_adapt) |
                  (commit_request & (owner_adapt | seq_hold)) |
                  ((commit_request | publish_request) & lane_reset) |
                  (owner_change & commit_pending);

  // ---------------------------------------------------------------------------
  // Response and write strobes
  // ---------------------------------------------------------------------------
  assign refused = write_access & refuse;
  assign pslverr = access & (unmapped | (write_access & (read_only | refuse)));
  assign write = (write_access & ~refuse) ? (select & ~READ_ONLY) : '0;

endmodule
