// =============================================================================
// dm_coef_host_if.sv : register file access to the FFE coefficient banks
// =============================================================================

interface dm_coef_host_if;

  import dm_pkg::*;

  // Host requests, one-cycle strobes in the APB access phase
  logic                 wr_shadow;      // write one shadow word
  logic                 wr_staging;     // write one preset staging word
  logic [CURSOR_W:0]    wr_index;       // 0..31 taps, 32 cursor
  logic [COEF_W-1:0]    wr_data;
  logic                 commit;         // commit shadow to active
  logic                 publish;        // publish staging to preset
  logic [PRESET_INDEX_W-1:0] publish_index; // preset the publish writes
  logic [PRESET_INDEX_W-1:0] preset_sel;    // preset shown for readback
  logic                 owner_wr;       // ownership change
  coef_owner_e          owner_req;

  // Bank state for readback and refusal decisions
  coef_owner_e          owner;          // effective owner
  logic                 pending;        // a commit waits for its boundary
  commit_src_e          last_src;
  logic [15:0]          commit_count;
  logic                 commit_done;    // pulse, a commit took effect
  coef_set_t            active;
  coef_set_t            shadow;
  coef_set_t            staging;
  coef_set_t            preset;         // the preset that preset_sel names

  modport regs(
      output wr_shadow,
      output wr_staging,
      output wr_index,
      output wr_data,
      output commit,
      output publish,
      output publish_index,
      output preset_sel,
      output owner_wr,
      output owner_req,
      input owner,
      input pending,
      input last_src,
      input commit_count,
      input commit_done,
      input active,
      input shadow,
      input staging,
      input preset
  );

  modport ffe(
      input wr_shadow,
      input wr_staging,
      input wr_index,
      input wr_data,
      input commit,
      input publish,
      input publish_index,
      input preset_sel,
      input owner_wr,
      input owner_req,
      output owner,
      output pending,
      output last_src,
      output commit_count,
      output commit_done,
      output active,
      output shadow,
      output staging,
      output preset
  );

endinterface
