// =============================================================================
// dm_regs_coef.sv : coefficient bank registers and requests
// =============================================================================

module dm_regs_coef
  import dm_pkg::*;
  import dm_regs_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 presetn,
    input  logic                [ COEF_REGS-1:0]                 select,
    input  logic                [ COEF_REGS-1:0]                 write,
    input  logic                [   SLICE_W-1:0]                 index,
    input  logic                [APB_DATA_W-1:0]                 pwdata,
    input  logic                [APB_DATA_W-1:0]                 write_mask,
    input  logic                                                 ctrl_write,
    input  logic                                                 owner_written,
           dm_coef_host_if.regs                                  coef_host,
    output logic                [ COEF_REGS-1:0][APB_DATA_W-1:0] word
);

  // ---------------------------------------------------------------------------
  // Register selects
  // ---------------------------------------------------------------------------
  localparam int COEF_CMD = REG_COEF_CMD - COEF_FIRST;
  localparam int COEF_STATUS = REG_COEF_STATUS - COEF_FIRST;
  localparam int SHADOW_CURSOR = REG_SHADOW_CURSOR - COEF_FIRST;
  localparam int STAGING_CURSOR = REG_STAGING_CURSOR - COEF_FIRST;
  localparam int ACTIVE_CURSOR = REG_ACTIVE_CURSOR - COEF_FIRST;
  localparam int PRESET_CURSOR = REG_PRESET_CURSOR - COEF_FIRST;
  localparam int PRESET_SEL = REG_PRESET_SEL - COEF_FIRST;
  localparam int SHADOW_COEF = REG_SHADOW_COEF - COEF_FIRST;
  localparam int STAGING_COEF = REG_STAGING_COEF - COEF_FIRST;
  localparam int ACTIVE_COEF = REG_ACTIVE_COEF - COEF_FIRST;
  localparam int PRESET_COEF = REG_PRESET_COEF - COEF_FIRST;

  logic [PRESET_INDEX_W-1:0] preset_sel_q;

  // ---------------------------------------------------------------------------
  // Register words
  // ---------------------------------------------------------------------------
  logic [COEF_REGS-1:0][APB_DATA_W-1:0] word_next;

  always_comb begin
    word = '0;

    word[COEF_STATUS][COEF_STATUS_PENDING] = coef_host.pending;
    word[COEF_STATUS][COEF_STATUS_SOURCE+:$bits(commit_src_e)] = coef_host.last_src;
    word[COEF_STATUS][COEF_STATUS_COUNT+:16] = coef_host.commit_count;
    word[SHADOW_CURSOR][CURSOR_W-1:0] = coef_host.shadow.cursor;
    word[STAGING_CURSOR][CURSOR_W-1:0] = coef_host.staging.cursor;
    word[ACTIVE_CURSOR][CURSOR_W-1:0] = coef_host.active.cursor;
    word[PRESET_CURSOR][CURSOR_W-1:0] = coef_host.preset.cursor;
    word[PRESET_SEL][PRESET_SEL_INDEX_LSB+:PRESET_INDEX_W] = preset_sel_q;
    word[SHADOW_COEF] = APB_DATA_W'(signed'(coef_host.shadow.coef[index]));
    word[STAGING_COEF] = APB_DATA_W'(signed'(coef_host.staging.coef[index]));
    word[ACTIVE_COEF] = APB_DATA_W'(signed'(coef_host.active.coef[index]));
    word[PRESET_COEF] = APB_DATA_W'(signed'(coef_host.preset.coef[index]));
  end

  always_comb begin
    for (int r = 0; r < COEF_REGS; r++) begin
      word_next[r] = (word[r] & ~write_mask) | (pwdata & write_mask);
    end
  end

  // ---------------------------------------------------------------------------
  // Preset readback select
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!presetn) begin
      preset_sel_q <= '0;
    end else if (write[PRESET_SEL]) begin
      preset_sel_q <= word_next[PRESET_SEL][PRESET_SEL_INDEX_LSB+:PRESET_INDEX_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Bank requests
  // ---------------------------------------------------------------------------
  logic cursor_write;

  assign cursor_write = select[SHADOW_CURSOR] | select[STAGING_CURSOR];

  assign coef_host.wr_shadow = write[SHADOW_COEF] | write[SHADOW_CURSOR];
  assign coef_host.wr_staging = write[STAGING_COEF] | write[STAGING_CURSOR];
  assign coef_host.wr_index = cursor_write ? COEF_INDEX_CURSOR : COEF_INDEX_W'(index);
  assign coef_host.commit = write[COEF_CMD] & pwdata[CMD_COMMIT] & write_mask[CMD_COMMIT];
  assign coef_host.publish = write[COEF_CMD] & pwdata[CMD_PUBLISH] & write_mask[CMD_PUBLISH];
  assign coef_host.publish_index = pwdata[CMD_INDEX_LSB+:PRESET_INDEX_W];
  assign coef_host.preset_sel = preset_sel_q;
  assign coef_host.owner_wr   = ctrl_write & write_mask[CTRL_COEF_OWNER] &
                                (pwdata[CTRL_COEF_OWNER] != owner_written);
  assign coef_host.owner_req = pwdata[CTRL_COEF_OWNER] ? OWNER_ADAPT : OWNER_HOST;

  always_comb begin
    if (select[SHADOW_CURSOR]) begin
      coef_host.wr_data = COEF_W'(word_next[SHADOW_CURSOR][CURSOR_W-1:0]);
    end else if (select[STAGING_CURSOR]) begin
      coef_host.wr_data = COEF_W'(word_next[STAGING_CURSOR][CURSOR_W-1:0]);
    end else if (select[STAGING_COEF]) begin
      coef_host.wr_data = word_next[STAGING_COEF][COEF_W-1:0];
    end else begin
      coef_host.wr_data = word_next[SHADOW_COEF][COEF_W-1:0];
    end
  end

  // Read-only and command registers never store a write
  logic unused_write;
  assign unused_write = ^{
      write[COEF_STATUS],
      write[ACTIVE_CURSOR],
      write[PRESET_CURSOR],
      write[ACTIVE_COEF],
      write[PRESET_COEF],
      select[COEF_CMD],
      select[COEF_STATUS],
      select[ACTIVE_CURSOR],
      select[PRESET_CURSOR],
      select[PRESET_SEL],
      select[SHADOW_COEF],
      select[ACTIVE_COEF],
      select[PRESET_COEF]
  };

endmodule
