// =============================================================================
// dm_tx_regs.sv : transmit lane register file on APB4
// =============================================================================

module dm_tx_regs
  import dm_pkg::APB_ADDR_W;
  import dm_pkg::APB_DATA_W;
  import dm_pkg::APB_STRB_W;
  import dm_tx_pkg::*;
#(
    parameter int LANES = dm_pkg::LANE_WIDTH_DEFAULT
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  presetn,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    output logic                  irq,
           dm_tx_csr_if.regs      csr
);

  // ---------------------------------------------------------------------------
  // Map
  // ---------------------------------------------------------------------------
  localparam int WORD_LSB = 2;
  localparam int WORD_W   = APB_ADDR_W - WORD_LSB;
  localparam int INDEX_W  = $clog2(PD_POINTS);

  typedef logic [WORD_W-1:0] word_addr_t;

  localparam word_addr_t WORD_ID                = word_addr_t'(12'h000 >> WORD_LSB);
  localparam word_addr_t WORD_CTRL              = word_addr_t'(12'h004 >> WORD_LSB);
  localparam word_addr_t WORD_ENC_CTRL          = word_addr_t'(12'h008 >> WORD_LSB);
  localparam word_addr_t WORD_UPDATE            = word_addr_t'(12'h00C >> WORD_LSB);
  localparam word_addr_t WORD_STATUS            = word_addr_t'(12'h010 >> WORD_LSB);
  localparam word_addr_t WORD_IRQ_STATUS        = word_addr_t'(12'h014 >> WORD_LSB);
  localparam word_addr_t WORD_IRQ_ENABLE        = word_addr_t'(12'h018 >> WORD_LSB);
  localparam word_addr_t WORD_INFO              = word_addr_t'(12'h01C >> WORD_LSB);
  localparam word_addr_t WORD_UNDERFLOWS        = word_addr_t'(12'h020 >> WORD_LSB);
  localparam word_addr_t WORD_UNDERFLOW_CTRL    = word_addr_t'(12'h024 >> WORD_LSB);
  localparam word_addr_t WORD_PRBS_SEED         = word_addr_t'(12'h030 >> WORD_LSB);
  localparam word_addr_t WORD_PATTERN_LO        = word_addr_t'(12'h038 >> WORD_LSB);
  localparam word_addr_t WORD_PATTERN_HI        = word_addr_t'(12'h03C >> WORD_LSB);
  localparam word_addr_t WORD_COMMIT            = word_addr_t'(12'h040 >> WORD_LSB);
  localparam word_addr_t WORD_COMMIT_STATUS     = word_addr_t'(12'h044 >> WORD_LSB);
  localparam word_addr_t WORD_FFE_SHADOW_CURSOR = word_addr_t'(12'h048 >> WORD_LSB);
  localparam word_addr_t WORD_FFE_ACTIVE_CURSOR = word_addr_t'(12'h04C >> WORD_LSB);
  localparam word_addr_t WORD_FFE_SHADOW_COEF   = word_addr_t'(12'h080 >> WORD_LSB);
  localparam word_addr_t WORD_FFE_ACTIVE_COEF   = word_addr_t'(12'h0A0 >> WORD_LSB);
  localparam word_addr_t WORD_PD_SHADOW         = word_addr_t'(12'h100 >> WORD_LSB);
  localparam word_addr_t WORD_PD_ACTIVE         = word_addr_t'(12'h180 >> WORD_LSB);

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CTRL,
    REG_ENC_CTRL,
    REG_UPDATE,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_INFO,
    REG_UNDERFLOWS,
    REG_UNDERFLOW_CTRL,
    REG_PRBS_SEED,
    REG_PATTERN_LO,
    REG_PATTERN_HI,
    REG_COMMIT,
    REG_COMMIT_STATUS,
    REG_FFE_SHADOW_CURSOR,
    REG_FFE_ACTIVE_CURSOR,
    REG_FFE_SHADOW_COEF,
    REG_FFE_ACTIVE_COEF,
    REG_PD_SHADOW,
    REG_PD_ACTIVE,
    REG_COUNT
  } reg_e;

  typedef logic [REG_COUNT-1:0] reg_sel_t;

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h444D_5401;

  localparam int ENC_SOURCE_LSB     = 0;
  localparam int ENC_PRECODE        = 4;
  localparam int STATUS_RUNNING     = 0;
  localparam int STATUS_STARTED     = 1;
  localparam int STATUS_SOURCE_LSB  = 4;
  localparam int STATUS_PRECODE     = 8;
  localparam int INFO_WIDTH_LSB     = 0;
  localparam int INFO_WIDTH_W       = 9;
  localparam int INFO_LATENCY_LSB   = 16;
  localparam int INFO_LATENCY_W     = 5;
  localparam int COMMIT_FFE         = 0;
  localparam int COMMIT_PD          = 1;
  localparam int CMD_BIT            = 0;

  localparam int IRQ_W              = 3;
  localparam int IRQ_UNDERFLOW      = 0;
  localparam int IRQ_FFE_DONE       = 1;
  localparam int IRQ_PD_DONE        = 2;

  localparam logic [APB_DATA_W-1:0] COUNT_MAX = '1;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  function automatic tx_ffe_set_t ffe_reset_set();
    tx_ffe_set_t set;
    set         = '0;
    set.coef[0] = TX_COEF_W'(128);
    return set;
  endfunction

  function automatic pd_table_t pd_identity();
    pd_table_t table_out;
    for (int i = 0; i < PD_POINTS; i++) begin
      table_out[i] = PD_CODE_W'(-128 + 16 * i);
    end
    return table_out;
  endfunction

  localparam tx_ffe_set_t             FFE_RESET     = ffe_reset_set();
  localparam pd_table_t               PD_RESET      = pd_identity();
  localparam logic [  PRBS_ORDER-1:0] SEED_RESET    = '1;
  localparam logic [TX_PATTERN_W-1:0] PATTERN_RESET = {(TX_PATTERN_W / 8) {8'hE4}};

  // pprot and the byte address carry no meaning for this slave
  logic unused_inputs;
  assign unused_inputs = ^{pprot, paddr[WORD_LSB-1:0]};

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  word_addr_t         word_addr;
  reg_e               register;
  logic [INDEX_W-1:0] index;

  assign word_addr = paddr[APB_ADDR_W-1:WORD_LSB];

  function automatic logic in_array(word_addr_t addr, word_addr_t base, word_addr_t entries);
    return addr >= base && addr < base + entries;
  endfunction

  always_comb begin
    register = REG_NONE;
    index    = '0;
    case (word_addr)
      WORD_ID:                register = REG_ID;
      WORD_CTRL:              register = REG_CTRL;
      WORD_ENC_CTRL:          register = REG_ENC_CTRL;
      WORD_UPDATE:            register = REG_UPDATE;
      WORD_STATUS:            register = REG_STATUS;
      WORD_IRQ_STATUS:        register = REG_IRQ_STATUS;
      WORD_IRQ_ENABLE:        register = REG_IRQ_ENABLE;
      WORD_INFO:              register = REG_INFO;
      WORD_UNDERFLOWS:        register = REG_UNDERFLOWS;
      WORD_UNDERFLOW_CTRL:    register = REG_UNDERFLOW_CTRL;
      WORD_PRBS_SEED:         register = REG_PRBS_SEED;
      WORD_PATTERN_LO:        register = REG_PATTERN_LO;
      WORD_PATTERN_HI:        register = REG_PATTERN_HI;
      WORD_COMMIT:            register = REG_COMMIT;
      WORD_COMMIT_STATUS:     register = REG_COMMIT_STATUS;
      WORD_FFE_SHADOW_CURSOR: register = REG_FFE_SHADOW_CURSOR;
      WORD_FFE_ACTIVE_CURSOR: register = REG_FFE_ACTIVE_CURSOR;
      default: begin
        if (in_array(word_addr, WORD_FFE_SHADOW_COEF, word_addr_t'(TX_TAPS))) begin
          register = REG_FFE_SHADOW_COEF;
          index    = INDEX_W'(word_addr - WORD_FFE_SHADOW_COEF);
        end else if (in_array(word_addr, WORD_FFE_ACTIVE_COEF, word_addr_t'(TX_TAPS))) begin
          register = REG_FFE_ACTIVE_COEF;
          index    = INDEX_W'(word_addr - WORD_FFE_ACTIVE_COEF);
        end else if (in_array(word_addr, WORD_PD_SHADOW, word_addr_t'(PD_POINTS))) begin
          register = REG_PD_SHADOW;
          index    = INDEX_W'(word_addr - WORD_PD_SHADOW);
        end else if (in_array(word_addr, WORD_PD_ACTIVE, word_addr_t'(PD_POINTS))) begin
          register = REG_PD_ACTIVE;
          index    = INDEX_W'(word_addr - WORD_PD_ACTIVE);
        end
      end
    endcase
  end

  logic [TX_CURSOR_W-1:0] tap;

  assign tap = index[TX_CURSOR_W-1:0];

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  logic                    lane_en_q;
  tx_source_e              source_q;
  logic                    precode_q;
  tx_source_e              source_applied_q;
  logic                    precode_applied_q;
  logic                    running_q;
  logic [IRQ_W-1:0]        irq_status_q;
  logic [IRQ_W-1:0]        irq_enable_q;
  logic [APB_DATA_W-1:0]   underflows_q;
  logic [PRBS_ORDER-1:0]   seed_q;
  logic [TX_PATTERN_W-1:0] pattern_q;
  tx_ffe_set_t             ffe_shadow_q;
  pd_table_t               pd_shadow_q;

  tx_ffe_set_t             ffe_active;
  pd_table_t               pd_active;
  logic                    ffe_pending;
  logic                    pd_pending;
  logic                    ffe_done;
  logic                    pd_done;

  // ---------------------------------------------------------------------------
  // Read words
  // ---------------------------------------------------------------------------
  logic [APB_DATA_W-1:0] word;

  always_comb begin
    word = '0;
    case (register)
      REG_ID:                word = ID_VALUE;
      REG_CTRL:              word[0] = lane_en_q;
      REG_ENC_CTRL:          begin
        word[ENC_SOURCE_LSB+:2] = source_q;
        word[ENC_PRECODE]       = precode_q;
      end
      REG_STATUS:            begin
        word[STATUS_RUNNING]       = running_q;
        word[STATUS_STARTED]       = csr.started;
        word[STATUS_SOURCE_LSB+:2] = source_applied_q;
        word[STATUS_PRECODE]       = precode_applied_q;
      end
      REG_IRQ_STATUS:        word[IRQ_W-1:0] = irq_status_q;
      REG_IRQ_ENABLE:        word[IRQ_W-1:0] = irq_enable_q;
      REG_INFO:              begin
        word[INFO_WIDTH_LSB+:INFO_WIDTH_W]     = INFO_WIDTH_W'(LANES);
        word[INFO_LATENCY_LSB+:INFO_LATENCY_W] = INFO_LATENCY_W'(TX_LATENCY);
      end
      REG_UNDERFLOWS:        word = underflows_q;
      REG_PRBS_SEED:         word[PRBS_ORDER-1:0] = seed_q;
      REG_PATTERN_LO:        word = pattern_q[0+:APB_DATA_W];
      REG_PATTERN_HI:        word = pattern_q[APB_DATA_W+:APB_DATA_W];
      REG_COMMIT_STATUS:     begin
        word[COMMIT_FFE] = ffe_pending;
        word[COMMIT_PD]  = pd_pending;
      end
      REG_FFE_SHADOW_CURSOR: word[TX_CURSOR_W-1:0] = ffe_shadow_q.cursor;
      REG_FFE_ACTIVE_CURSOR: word[TX_CURSOR_W-1:0] = ffe_active.cursor;
      REG_FFE_SHADOW_COEF:   word = APB_DATA_W'(signed'(ffe_shadow_q.coef[tap]));
      REG_FFE_ACTIVE_COEF:   word = APB_DATA_W'(signed'(ffe_active.coef[tap]));
      REG_PD_SHADOW:         word = APB_DATA_W'(signed'(pd_shadow_q[index]));
      REG_PD_ACTIVE:         word = APB_DATA_W'(signed'(pd_active[index]));
      default:               word = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------
  logic                  access;
  logic                  write_access;
  logic                  strobed;
  logic                  unmapped;
  logic                  read_only;
  logic [APB_DATA_W-1:0] write_mask;
  logic [APB_DATA_W-1:0] word_next;

  assign access       = psel && penable && presetn;
  assign write_access = access && pwrite;
  assign strobed      = |pstrb;
  assign unmapped     = register == REG_NONE;
  assign read_only    = register inside {REG_ID, REG_STATUS, REG_INFO, REG_UNDERFLOWS,
                                         REG_COMMIT_STATUS, REG_FFE_ACTIVE_CURSOR,
                                         REG_FFE_ACTIVE_COEF, REG_PD_ACTIVE};

  for (genvar b = 0; b < APB_STRB_W; b++) begin : g_mask
    assign write_mask[8*b+:8] = {8{pstrb[b]}};
  end

  assign word_next = (word & ~write_mask) | (pwdata & write_mask);

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  logic commit_ffe_request;
  logic commit_pd_request;

  assign commit_ffe_request = register == REG_COMMIT && pstrb[0] && pwdata[COMMIT_FFE];
  assign commit_pd_request  = register == REG_COMMIT && pstrb[0] && pwdata[COMMIT_PD];

  // ---------------------------------------------------------------------------
  // Refusals
  // ---------------------------------------------------------------------------
  // A write that commits both banks is refused whole when either is pending.
  logic refuse;

  always_comb begin
    case (register)
      REG_ENC_CTRL:          refuse = word_next[ENC_SOURCE_LSB+:2] == 2'd3;
      REG_PRBS_SEED:         refuse = word_next[PRBS_ORDER-1:0] == '0;
      REG_FFE_SHADOW_CURSOR: refuse = ffe_pending;
      REG_FFE_SHADOW_COEF:   refuse = ffe_pending;
      REG_PD_SHADOW:         refuse = pd_pending;
      REG_COMMIT: begin
        refuse = (commit_ffe_request || commit_pd_request) &&
                 (!rst_n || (commit_ffe_request && ffe_pending) || (commit_pd_request && pd_pending));
      end
      default:               refuse = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Response and write strobes
  // ---------------------------------------------------------------------------
  logic     write_enable;
  // Read-only registers and the unmapped select never get a write strobe
  /* verilator lint_off UNUSEDSIGNAL */
  reg_sel_t write;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pready       = presetn;
  assign pslverr      = access && (unmapped || (pwrite && read_only) || (pwrite && strobed && refuse));
  assign prdata       = (access && !pwrite) ? word : '0;
  assign write_enable = write_access && strobed && !unmapped && !read_only && !refuse;

  for (genvar r = 0; r < REG_COUNT; r++) begin : g_write
    assign write[r] = write_enable && register == reg_e'(r);
  end

  logic apply;
  logic underflow_clear;
  logic commit_ffe;
  logic commit_pd;

  assign apply           = write[REG_UPDATE] && pstrb[0] && pwdata[CMD_BIT];
  assign underflow_clear = write[REG_UNDERFLOW_CTRL] && pstrb[0] && pwdata[CMD_BIT];
  assign commit_ffe      = write_enable && commit_ffe_request;
  assign commit_pd       = write_enable && commit_pd_request;

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!presetn) begin
      lane_en_q         <= 1'b0;
      source_q          <= TX_SOURCE_STREAM;
      precode_q         <= 1'b0;
      source_applied_q  <= TX_SOURCE_STREAM;
      precode_applied_q <= 1'b0;
      irq_enable_q      <= '0;
      seed_q            <= SEED_RESET;
      pattern_q         <= PATTERN_RESET;
    end else begin
      if (write[REG_CTRL]) begin
        lane_en_q <= word_next[0];
      end

      if (write[REG_ENC_CTRL]) begin
        source_q  <= tx_source_e'(word_next[ENC_SOURCE_LSB+:2]);
        precode_q <= word_next[ENC_PRECODE];
      end

      if (apply) begin
        source_applied_q  <= source_q;
        precode_applied_q <= precode_q;
      end

      if (write[REG_IRQ_ENABLE]) begin
        irq_enable_q <= word_next[IRQ_W-1:0];
      end

      if (write[REG_PRBS_SEED]) begin
        seed_q <= word_next[PRBS_ORDER-1:0];
      end

      if (write[REG_PATTERN_LO]) begin
        pattern_q[0+:APB_DATA_W] <= word_next;
      end

      if (write[REG_PATTERN_HI]) begin
        pattern_q[APB_DATA_W+:APB_DATA_W] <= word_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    running_q <= csr.run;
  end

  // ---------------------------------------------------------------------------
  // Shadow banks
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!presetn) begin
      ffe_shadow_q <= FFE_RESET;
      pd_shadow_q  <= PD_RESET;
    end else begin
      if (write[REG_FFE_SHADOW_CURSOR]) begin
        ffe_shadow_q.cursor <= word_next[TX_CURSOR_W-1:0];
      end

      if (write[REG_FFE_SHADOW_COEF]) begin
        ffe_shadow_q.coef[tap] <= word_next[TX_COEF_W-1:0];
      end

      if (write[REG_PD_SHADOW]) begin
        pd_shadow_q[index] <= word_next[PD_CODE_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Active banks
  // ---------------------------------------------------------------------------
  dm_tx_regs_bank #(
      .WIDTH($bits(tx_ffe_set_t)),
      .LAG  (TX_FFE_COMMIT_LAG),
      .RESET(FFE_RESET)
  ) u_ffe_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .presetn(presetn),
      .commit (commit_ffe),
      .shadow (ffe_shadow_q),
      .pending(ffe_pending),
      .done   (ffe_done),
      .active (ffe_active)
  );

  dm_tx_regs_bank #(
      .WIDTH($bits(pd_table_t)),
      .LAG  (TX_PD_COMMIT_LAG),
      .RESET(PD_RESET)
  ) u_pd_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .presetn(presetn),
      .commit (commit_pd),
      .shadow (pd_shadow_q),
      .pending(pd_pending),
      .done   (pd_done),
      .active (pd_active)
  );

  // ---------------------------------------------------------------------------
  // Underflow counter
  // ---------------------------------------------------------------------------
  // An underflow counted in the cycle of a clear leaves the count at 1.
  always_ff @(posedge clk) begin
    if (!presetn) begin
      underflows_q <= '0;
    end else if (csr.underflow) begin
      if (underflow_clear) begin
        underflows_q <= 32'd1;
      end else if (underflows_q != COUNT_MAX) begin
        underflows_q <= underflows_q + 1'b1;
      end
    end else if (underflow_clear) begin
      underflows_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_event                = '0;
    irq_event[IRQ_UNDERFLOW] = csr.underflow;
    irq_event[IRQ_FFE_DONE]  = ffe_done;
    irq_event[IRQ_PD_DONE]   = pd_done;
  end

  assign irq_clear = write[REG_IRQ_STATUS] ? pwdata[IRQ_W-1:0] & write_mask[IRQ_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      irq_status_q <= '0;
      irq          <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
      irq          <= |(irq_status_q & irq_enable_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Lane configuration
  // ---------------------------------------------------------------------------
  // The encoder takes the pattern and the seed one cycle after the slot, so
  // they reach it through one more register. A write in cycle t then reaches
  // slot t + 1 and no earlier one.
  logic [TX_PATTERN_W-1:0] pattern_slot_q;
  logic [PRBS_ORDER-1:0]   seed_slot_q;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      pattern_slot_q <= PATTERN_RESET;
      seed_slot_q    <= SEED_RESET;
    end else begin
      pattern_slot_q <= pattern_q;
      seed_slot_q    <= seed_q;
    end
  end

  assign csr.run      = lane_en_q && rst_n && presetn;
  assign csr.source   = source_applied_q;
  assign csr.precode  = precode_applied_q;
  assign csr.pattern  = pattern_slot_q;
  assign csr.seed     = seed_slot_q;
  assign csr.ffe_set  = ffe_active;
  assign csr.pd_table = pd_active;

endmodule
