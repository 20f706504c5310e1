// =============================================================================
// dm_loop_csr_if.sv : loop settings and status between registers and loops
// =============================================================================

interface dm_loop_csr_if;

  import dm_pkg::*;

  // Settings (unshadowed)
  cdr_cfg_t                    cdr_cfg;
  adapt_cfg_t                  adapt_cfg;
  seq_cfg_t                    seq_cfg;
  logic [PI_W-1:0]             pi_manual;
  logic                        relock_cmd;     // pulse, SEQ_CMD.RELOCK

  // Clock recovery status
  logic [FREQ_W-1:0]           cdr_freq;
  logic [PHASE_W-1:0]          cdr_phase;

  // Adaptation status
  logic [COUNT_W-1:0]          adapt_updates;

  // Sequencer status
  relock_cause_e               seq_cause;
  logic [SEQ_BINS_W-1:0]       seq_bin;
  logic [COUNT_W-1:0]          seq_relocks;
  logic [COUNT_W-1:0]          seq_lock_time;
  logic                        seq_relock;     // pulse, a relock started
  logic                        seq_hold;       // sequencer holds the active bank
  logic [PRESET_INDEX_W-1:0]   seq_preset;     // preset in use
  logic [PRESET_INDEX_W-1:0]   seq_last;       // preset that last locked
  logic                        seq_last_valid;
  logic [PRESETS-1:0][PRESET_INDEX_W-1:0] seq_order;  // search order, [0] first
  logic [PRESETS-1:0][SEQ_SCORE_W-1:0]    seq_score;  // ranking scores

  modport regs(
      output cdr_cfg,
      output adapt_cfg,
      output seq_cfg,
      output pi_manual,
      output relock_cmd,
      input cdr_freq,
      input cdr_phase,
      input adapt_updates,
      input seq_cause,
      input seq_bin,
      input seq_relocks,
      input seq_lock_time,
      input seq_relock,
      input seq_hold,
      input seq_preset,
      input seq_last,
      input seq_last_valid,
      input seq_order,
      input seq_score
  );

  modport cdr(
      input cdr_cfg,
      input seq_cfg,
      input pi_manual,
      output cdr_freq,
      output cdr_phase
  );

  modport adapt(input adapt_cfg, output adapt_updates);

  modport seq(
      input seq_cfg,
      input adapt_cfg,
      input relock_cmd,
      output seq_cause,
      output seq_bin,
      output seq_relocks,
      output seq_lock_time,
      output seq_relock,
      output seq_hold,
      output seq_preset,
      output seq_last,
      output seq_last_valid,
      output seq_order,
      output seq_score
  );

endinterface
