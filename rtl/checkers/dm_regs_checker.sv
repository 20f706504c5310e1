// =============================================================================
// dm_regs_checker.sv : APB4 slave, interrupt and port register checks
// =============================================================================

module dm_regs_checker
  import dm_pkg::*;
  import dm_regs_pkg::*;
(
    input logic                                  clk,
    input logic                                  presetn,
    input logic                                  psel,
    input logic                                  penable,
    input logic                                  pwrite,
    input logic     [APB_ADDR_W-1:0]             paddr,
    input logic     [APB_DATA_W-1:0]             pwdata,
    input logic     [APB_STRB_W-1:0]             pstrb,
    input logic     [APB_DATA_W-1:0]             prdata,
    input logic                                  pready,
    input logic                                  pslverr,
    input reg_sel_t                              select,
    input reg_sel_t                              write,
    input logic                                  refused,
    input logic                                  seq_hold,
    input logic     [     IRQ_W-1:0]             irq_status,
    input logic     [     IRQ_W-1:0]             irq_enable,
    input logic                                  irq,
    input logic                                  relock,
    input logic                                  relock_cmd,
    input logic                                  phase_enable,
    input logic     [      PI_W-1:0]             phase_code,
    input logic     [      PI_W-1:0]             pi_manual,
    input logic     [      PI_W-1:0]             pi_code,
    input logic                                  cal_enable,
    input logic     [    SLICES-1:0][TRIM_W-1:0] cal_trim,
    input logic     [    SLICES-1:0][TRIM_W-1:0] trim,
    input logic     [    SLICES-1:0][TRIM_W-1:0] skew_trim,
    input logic                                  monitor_command,
    input logic                                  hist_index_write,
    input logic                                  hist_data_read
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
