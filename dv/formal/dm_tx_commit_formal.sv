// =============================================================================
// dm_tx_commit_formal.sv : transmit bank commits against an APB-level model
// =============================================================================

module dm_tx_commit_formal
  import dm_pkg::APB_ADDR_W;
  import dm_pkg::APB_DATA_W;
  import dm_pkg::APB_STRB_W;
  import dm_tx_pkg::*;
#(
    parameter int LANES = 32
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  presetn,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [           2:0] pprot,
    input logic                  underflow,
    input logic                  started
);

  localparam int AGE_W = $clog2(TX_PD_COMMIT_LAG + 1);

  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT      = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_FFE_CURSOR  = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_FFE_COEF    = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_PD_SHADOW   = 12'h100;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  dm_tx_csr_if csr ();

  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  dm_tx_regs #(
      .LANES(LANES)
  ) u_unit (
      .clk    (clk),
      .rst_n  (rst_n),
      .presetn(presetn),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .csr    (csr)
  );

  assign csr.underflow = underflow;
  assign csr.started   = started;

  // ---------------------------------------------------------------------------
  // Start in reset
  // ---------------------------------------------------------------------------
  logic up_q = 1'b0;

  always_ff @(posedge clk) begin
    up_q <= 1'b1;
  end

  always_comb begin
    if (!up_q) begin
      assume (!presetn);
    end
  end

  // ---------------------------------------------------------------------------
  // Reset banks
  // ---------------------------------------------------------------------------
  function automatic tx_ffe_set_t reset_set();
    tx_ffe_set_t set;
    set         = '0;
    set.coef[0] = TX_COEF_W'(128);
    return set;
  endfunction

  function automatic pd_table_t identity_table();
    pd_table_t table_out;
    for (int i = 0; i < PD_POINTS; i++) begin
      table_out[i] = PD_CODE_W'(-128 + 16 * i);
    end
    return table_out;
  endfunction

  // Strobed update of a signed 9-bit field, bit 8 in byte 1
  function automatic logic [8:0] strobed9(input logic [8:0] old, input logic [APB_DATA_W-1:0] data,
                                          input logic [APB_STRB_W-1:0] strobe);
    logic [8:0] value;
    value = old;
    if (strobe[0]) value[7:0] = data[7:0];
    if (strobe[1]) value[8] = data[8];
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference register file
  // ---------------------------------------------------------------------------
  logic                     write;
  logic                     want_ffe;
  logic                     want_pd;
  logic                     commit_write;
  logic                     commit_refused;
  logic                     ffe_pending;
  logic                     pd_pending;
  logic                     ffe_copy;
  logic                     pd_copy;
  logic [APB_ADDR_W-1:0]    word;

  tx_ffe_set_t              ffe_shadow_q;
  tx_ffe_set_t              ffe_active_q;
  pd_table_t                pd_shadow_q;
  pd_table_t                pd_active_q;
  logic [AGE_W-1:0]         ffe_age_q;
  logic [AGE_W-1:0]         pd_age_q;

  assign write          = psel && penable && pwrite && presetn;
  assign word           = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign commit_write   = write && word == ADDR_COMMIT;
  assign want_ffe       = commit_write && pstrb[0] && pwdata[0];
  assign want_pd        = commit_write && pstrb[0] && pwdata[1];
  assign ffe_pending    = ffe_age_q != '0;
  assign pd_pending     = pd_age_q != '0;
  assign commit_refused = !rst_n || (want_ffe && ffe_pending) || (want_pd && pd_pending);
  assign ffe_copy       = ffe_pending && (ffe_age_q == AGE_W'(TX_FFE_COMMIT_LAG) || !rst_n);
  assign pd_copy        = pd_pending && (pd_age_q == AGE_W'(TX_PD_COMMIT_LAG) || !rst_n);

  always_ff @(posedge clk) begin
    if (!presetn) begin
      ffe_shadow_q <= reset_set();
      ffe_active_q <= reset_set();
      pd_shadow_q  <= identity_table();
      pd_active_q  <= identity_table();
      ffe_age_q    <= '0;
      pd_age_q     <= '0;
    end else begin

      // Shadow writes, refused while the bank is pending
      if (write && !ffe_pending) begin
        if (word == ADDR_FFE_CURSOR && pstrb[0]) begin
          ffe_shadow_q.cursor <= pwdata[TX_CURSOR_W-1:0];
        end
        for (int k = 0; k < TX_TAPS; k++) begin
          if (word == ADDR_FFE_COEF + APB_ADDR_W'(4 * k)) begin
            ffe_shadow_q.coef[k] <= strobed9(ffe_shadow_q.coef[k], pwdata, pstrb);
          end
        end
      end
      if (write && !pd_pending) begin
        for (int i = 0; i < PD_POINTS; i++) begin
          if (word == ADDR_PD_SHADOW + APB_ADDR_W'(4 * i)) begin
            pd_shadow_q[i] <= strobed9(pd_shadow_q[i], pwdata, pstrb);
          end
        end
      end

      // Commit windows
      if (ffe_copy) begin
        ffe_active_q <= ffe_shadow_q;
        ffe_age_q    <= '0;
      end else if (ffe_pending) begin
        ffe_age_q <= ffe_age_q + 1'b1;
      end else if (want_ffe && !commit_refused) begin
        ffe_age_q <= AGE_W'(1);
      end

      if (pd_copy) begin
        pd_active_q <= pd_shadow_q;
        pd_age_q    <= '0;
      end else if (pd_pending) begin
        pd_age_q <= pd_age_q + 1'b1;
      end else if (want_pd && !commit_refused) begin
        pd_age_q <= AGE_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (up_q) begin

      // Active banks change only at the end of a copy cycle, to the shadow
      assert (csr.ffe_set == ffe_active_q);
      assert (csr.pd_table == pd_active_q);

      // Commit refusal
      if (want_ffe || want_pd) begin
        assert (pslverr == commit_refused);
      end
    end
  end

endmodule
