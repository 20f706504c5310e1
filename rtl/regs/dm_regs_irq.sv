// =============================================================================
// dm_regs_irq.sv : interrupt status, enable and irq output
// =============================================================================

module dm_regs_irq
  import dm_pkg::*;
(
    input  logic             clk,
    input  logic             presetn,
    input  logic             los,
    input  logic             prbs_locked,
    input  logic             locked,
    input  logic             out_drop,
    input  logic             refused,
    input  logic             commit_done,
    input  logic             relock,
    input  logic [IRQ_W-1:0] clear,
    input  logic             enable_write,
    input  logic [IRQ_W-1:0] enable_data,
    output logic [IRQ_W-1:0] status,
    output logic [IRQ_W-1:0] enable,
    output logic             irq
);

  // ---------------------------------------------------------------------------
  // Status change detect
  // ---------------------------------------------------------------------------
  // The previous values follow the status through presetn as well, so a
  // change that happens during presetn is never recorded once it ends.
  logic los_last;
  logic prbs_locked_last;
  logic locked_last;

  always_ff @(posedge clk) begin
    los_last         <= los;
    prbs_locked_last <= prbs_locked;
    locked_last      <= locked;
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic [IRQ_W-1:0] event_set;

  always_comb begin
    event_set                  = '0;
    event_set[IRQ_LOS_CHANGE]  = los != los_last;
    event_set[IRQ_PRBS_CHANGE] = prbs_locked != prbs_locked_last;
    event_set[IRQ_OUT_DROP]    = out_drop;
    event_set[IRQ_COEF_REFUSE] = refused;
    event_set[IRQ_COMMIT_DONE] = commit_done;
    event_set[IRQ_LOCK_CHANGE] = locked != locked_last;
    event_set[IRQ_RELOCK]      = relock;
  end

  // ---------------------------------------------------------------------------
  // Status, enable and irq
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!presetn) begin
      status <= '0;
      enable <= '0;
      irq    <= 1'b0;
    end else begin
      status <= (status & ~clear) | event_set;
      if (enable_write) begin
        enable <= enable_data;
      end
      irq <= |(status & enable);
    end
  end

endmodule
