// =============================================================================
// dm_coef_if.sv : adaptation and sequencer access to the coefficient banks
// =============================================================================

interface dm_coef_if;

  import dm_pkg::*;

  // Adaptation engine, honoured only under adaptation ownership
  logic                 adapt_wr;       // write one shadow word
  logic [CURSOR_W:0]    adapt_index;    // 0..31 taps, 32 cursor
  logic [COEF_W-1:0]    adapt_data;
  logic                 adapt_commit;   // request a shadow commit
  logic                 adapt_enable;   // sequencer allows adaptation commits

  // Link sequencer
  logic                 seq_preset;     // load the preset bank (cancels others)
  logic                 seq_shadow;     // commit the shadow bank
  logic [PRESET_INDEX_W-1:0] seq_index; // preset to load, with seq_preset
  logic                 seq_hold;       // sequencer holds the active bank

  // Bank events and state
  coef_owner_e          owner;
  logic                 commit_done;    // pulse
  commit_src_e          commit_src;     // source of the commit that took effect
  logic                 adapt_cancel;   // pulse, an adaptation commit was dropped
  logic                 reload;         // pulse, accumulators reload from active
  coef_set_t            active;

  modport ffe(
      input adapt_wr,
      input adapt_index,
      input adapt_data,
      input adapt_commit,
      input adapt_enable,
      input seq_preset,
      input seq_shadow,
      input seq_index,
      input seq_hold,
      output owner,
      output commit_done,
      output commit_src,
      output adapt_cancel,
      output reload,
      output active
  );

  modport adapt(
      output adapt_wr,
      output adapt_index,
      output adapt_data,
      output adapt_commit,
      input adapt_enable,
      input owner,
      input commit_done,
      input commit_src,
      input adapt_cancel,
      input reload,
      input active
  );

  modport seq(
      output adapt_enable,
      output seq_preset,
      output seq_shadow,
      output seq_index,
      output seq_hold,
      input owner,
      input commit_done,
      input commit_src
  );

endinterface
