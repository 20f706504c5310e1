// =============================================================================
// dm_regs_checker.sv : APB4 slave, interrupt and port register checks
// =============================================================================

module dm_regs_checker
  import dm_pkg::*;
  import dm_regs_pkg::*;
#(
    parameter int STATES  = MLSE_STATES,
    parameter int ENTRIES = mlse_entries(STATES)
) (
    input logic                                               clk,
    input logic                                               presetn,
    input logic                                               psel,
    input logic                                               penable,
    input logic                                               pwrite,
    input logic     [        APB_ADDR_W-1:0]                  paddr,
    input logic     [        APB_DATA_W-1:0]                  pwdata,
    input logic     [        APB_STRB_W-1:0]                  pstrb,
    input logic     [        APB_DATA_W-1:0]                  prdata,
    input logic                                               pready,
    input logic                                               pslverr,
    input reg_sel_t                                           select,
    input reg_sel_t                                           write,
    input logic                                               refused,
    input logic                                               seq_hold,
    input logic     [             IRQ_W-1:0]                  irq_status,
    input logic     [             IRQ_W-1:0]                  irq_enable,
    input logic                                               irq,
    input logic                                               relock,
    input logic                                               relock_cmd,
    input logic                                               phase_enable,
    input logic     [              PI_W-1:0]                  phase_code,
    input logic     [              PI_W-1:0]                  pi_manual,
    input logic     [              PI_W-1:0]                  pi_code,
    input logic                                               cal_enable,
    input logic     [            SLICES-1:0][     TRIM_W-1:0] cal_trim,
    input logic     [            SLICES-1:0][     TRIM_W-1:0] trim,
    input logic     [            SLICES-1:0][     TRIM_W-1:0] skew_trim,
    input logic                                               monitor_command,
    input logic                                               hist_index_write,
    input logic                                               hist_data_read,
    input logic     [           ENTRIES-1:0][LEVEL_ACC_W-1:0] level_entry,
    input logic                                               level_wr,
    input logic     [LEVEL_WIDE_INDEX_W-1:0]                  level_wr_index,
    input logic     [                   1:0]                  level_wr_bytes,
    input logic     [            BETA_W-1:0]                  level_init_beta,
    input logic     [            BETA_W-1:0]                  adapt_init_beta,
    input logic     [            BETA_W-1:0]                  target_beta
);

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  logic started;
  logic setup;
  logic access;
  logic done;

  // Checks start after the first cycle with presetn low, because the state
  // before it is the random initial state. The flag itself starts at 0.
  initial begin
    started = 1'b0;
  end

  always @(posedge clk) begin
    if (!presetn) begin
      started <= 1'b1;
    end
  end

  assign setup  = psel & ~penable;
  assign access = psel & penable;
  assign done   = access & pready;

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Master side of the protocol
  // ---------------------------------------------------------------------------
  // The slave registers its address decode in the setup phase, so these rules
  // are what make that decode valid in the access phase.
  a_setup_to_access :
  assert property (disable iff (!started || !presetn) setup |=> access);

  a_penable_with_psel :
  assert property (disable iff (!started || !presetn) penable |-> psel);

  a_access_after_setup :
  assert property (disable iff (!started || !presetn) access |-> $past(psel));

  a_stable_request :
  assert property (disable iff (!started || !presetn) access |-> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_wait_holds_access :
  assert property (disable iff (!started || !presetn) access && !pready |=> access);

  // ---------------------------------------------------------------------------
  // Slave response
  // ---------------------------------------------------------------------------
  a_pready_reset :
  assert property (pready == presetn);

  a_no_transfer_in_reset :
  assert property (!presetn |-> !done);

  a_pslverr_in_access :
  assert property (pslverr |-> done);

  a_prdata_known :
  assert property (done && !pwrite |-> !$isunknown(prdata));

  a_response_known :
  assert property (disable iff (!started || !presetn) !$isunknown({pready, pslverr, irq}));

  a_select_one_hot :
  assert property (disable iff (!started || !presetn) access |-> $onehot0(select));

  a_write_in_access :
  assert property (|write |-> done && pwrite && (write == select));

  a_refused_is_error :
  assert property (refused |-> pslverr && write == '0);

  // A commit while the sequencer holds the bank is refused whole, under
  // either owner, so a publish in the same write is lost too.
  a_hold_refuses_commit :
  assert property (disable iff (!started || !presetn)
      done && pwrite && select[REG_COEF_CMD] && pstrb[0] && pwdata[CMD_COMMIT] && seq_hold |->
      pslverr && refused && write == '0);

  c_regs_commit_refused_hold :
  cover property (disable iff (!started || !presetn)
      done && pwrite && select[REG_COEF_CMD] && pstrb[0] && pwdata[CMD_COMMIT] && seq_hold);

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  // Every register covers a word range from its base, and an access outside
  // all of them completes with an error and reads 0.
  int word_address;
  assign word_address = int'(paddr) >> WORD_LSB;

  for (genvar r = 0; r < REG_COUNT; r++) begin : g_decode
    localparam int FIRST_WORD = int'(reg_address(reg_e'(r))) >> WORD_LSB;
    localparam int WORDS = 1 << reg_index_w(reg_e'(r));

    logic in_range;
    assign in_range = word_address >= FIRST_WORD && word_address < FIRST_WORD + WORDS;

    a_select_range :
    assert property (disable iff (!started || !presetn) access |-> select[r] == in_range);
  end

  a_unmapped_error :
  assert property (disable iff (!started || !presetn) done && select == '0 |-> pslverr && prdata == '0);

  a_read_only_error :
  assert property (disable iff (!started || !presetn)
      done && pwrite && (|pstrb) && (|(select & READ_ONLY)) |-> pslverr);

  // ---------------------------------------------------------------------------
  // Level table access
  // ---------------------------------------------------------------------------
  // The entry is taken from paddr here, and the readback from the estimator's
  // own entries, so neither goes through the register file's decode.
  logic                          level_access;
  logic [LEVEL_WIDE_INDEX_W-1:0] access_entry;
  logic                          entry_present;
  logic [        APB_DATA_W-1:0] entry_word;

  assign level_access = select[REG_LEVEL_TABLE] || select[REG_LEVEL_WIDE];
  assign access_entry = select[REG_LEVEL_WIDE] ? paddr[WORD_LSB+:LEVEL_WIDE_INDEX_W] :
                                                 LEVEL_WIDE_INDEX_W'(paddr[WORD_LSB+:LEVEL_INDEX_W]);
  assign entry_present = int'(access_entry) < ENTRIES;

  always_comb begin
    entry_word = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (int'(access_entry) == i) begin
        entry_word = APB_DATA_W'(signed'(level_entry[i]));
      end
    end
  end

  a_level_readback :
  assert property (disable iff (!started || !presetn)
      done && !pwrite && level_access |-> !pslverr && prdata == entry_word);

  a_level_write_request :
  assert property (disable iff (!started || !presetn)
      done && pwrite && (|pstrb) && level_access && entry_present |->
      level_wr && level_wr_index == access_entry && level_wr_bytes == pstrb[1:0] && !pslverr);

  a_level_write_in_table :
  assert property (disable iff (!started || !presetn)
      level_wr |-> done && pwrite && level_access && entry_present);

  a_level_absent_no_error :
  assert property (disable iff (!started || !presetn)
      done && level_access && !entry_present |-> !pslverr && !level_wr);

  // ---------------------------------------------------------------------------
  // Build fields
  // ---------------------------------------------------------------------------
  a_mlse_states_field :
  assert property (disable iff (!started || !presetn)
      done && !pwrite && select[REG_MLSE_CTRL] |->
      prdata[MLSE_STATES_LSB+:MLSE_STATES_W] == MLSE_STATES_W'(STATES));

  if (STATES == MLSE_WIDE_STATES) begin : g_beta
    a_adapt_init_beta_readback :
    assert property (disable iff (!started || !presetn)
        done && !pwrite && select[REG_ADAPT_INIT] |->
        prdata[ADAPT_BETA_LSB+:BETA_W] == adapt_init_beta);

    a_level_init_beta_readback :
    assert property (disable iff (!started || !presetn)
        done && !pwrite && select[REG_LEVEL_INIT] |->
        prdata[LEVEL_BETA_LSB+:BETA_W] == level_init_beta);

    a_target_beta_readback :
    assert property (disable iff (!started || !presetn)
        done && !pwrite && select[REG_ADAPT_TARGET] |->
        prdata[ADAPT_BETA_LSB+:BETA_W] == target_beta);

    c_regs_level_wide_write :
    cover property (disable iff (!started || !presetn)
        done && pwrite && (|pstrb[1:0]) && select[REG_LEVEL_WIDE] &&
        access_entry >= LEVEL_WIDE_INDEX_W'(LEVEL_ENTRIES));
  end else begin : g_no_beta
    a_beta_outputs_zero :
    assert property (disable iff (!started || !presetn) $past(
        presetn
    ) |-> adapt_init_beta == '0 && level_init_beta == '0);

    a_beta_reads_zero :
    assert property (disable iff (!started || !presetn)
        done && !pwrite && (select[REG_ADAPT_INIT] || select[REG_ADAPT_TARGET] ||
                            select[REG_LEVEL_INIT]) |-> prdata[ADAPT_BETA_LSB+:BETA_W] == '0);

    c_regs_level_wide_absent :
    cover property (disable iff (!started || !presetn)
        done && pwrite && (|pstrb[1:0]) && select[REG_LEVEL_WIDE] && !entry_present);

    // The register file ignores the adapted beta in this build
    logic unused_target_beta;
    assign unused_target_beta = ^target_beta;
  end

  // ---------------------------------------------------------------------------
  // Interrupt output
  // ---------------------------------------------------------------------------
  a_irq_reset :
  assert property (disable iff (!started || !presetn) !$past(presetn) |-> !irq && irq_status == '0);

  a_irq_follows_status :
  assert property (disable iff (!started || !presetn) $past(
      presetn
  ) |-> irq == $past(
      |(irq_status & irq_enable)
  ));

  a_relock_sets_status :
  assert property (disable iff (!started || !presetn) relock |=> irq_status[IRQ_RELOCK]);

  a_relock_cmd_on_write :
  assert property (disable iff (!started || !presetn) relock_cmd |-> done && pwrite && !pslverr);

  // ---------------------------------------------------------------------------
  // Monitor requests
  // ---------------------------------------------------------------------------
  a_monitor_command_on_write :
  assert property (disable iff (!started || !presetn)
      monitor_command |-> done && pwrite && !pslverr && write[REG_MON_CMD]);

  a_hist_index_on_write :
  assert property (disable iff (!started || !presetn) hist_index_write |-> write[REG_HIST_INDEX]);

  a_hist_data_read :
  assert property (disable iff (!started || !presetn)
      hist_data_read == (done && !pwrite && select[REG_HIST_DATA]));

  a_hist_data_no_error :
  assert property (disable iff (!started || !presetn)
      done && select[REG_HIST_DATA] && !pwrite |-> !pslverr);

  // ---------------------------------------------------------------------------
  // Port registers
  // ---------------------------------------------------------------------------
  a_pi_code_register :
  assert property (disable iff (!started || !presetn) pi_code == ($past(
      presetn
  ) ? $past(
      phase_enable ? phase_code : pi_manual
  ) : '0));

  a_skew_trim_register :
  assert property (disable iff (!started || !presetn) skew_trim == ($past(
      presetn
  ) ? $past(
      cal_enable ? cal_trim : trim
  ) : '0));

endmodule
