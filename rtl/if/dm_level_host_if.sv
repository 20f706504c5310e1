// =============================================================================
// dm_level_host_if.sv : register file access to the level table
// =============================================================================

interface dm_level_host_if #(
    parameter int ENTRIES = dm_pkg::LEVEL_ENTRIES
);

  import dm_pkg::*;

  // Host requests, one-cycle strobes in the APB access phase
  logic                                         wr;
  logic [LEVEL_WIDE_INDEX_W-1:0]                wr_index;  // entries 0 to 63
  logic [LEVEL_ACC_W-1:0]                       wr_data;
  logic [1:0]                                   wr_bytes;  // byte strobes 1:0
  logic                                         init;

  // Settings (unshadowed)
  logic                                         freeze;
  logic [LEVEL_STEP_W-1:0]                      step;
  logic [SCALE_W-1:0]                           init_scale;
  logic [ALPHA_W-1:0]                           init_alpha;
  logic [BETA_W-1:0]                            init_beta;

  // Sequencer INIT at MLSE enable, wins over a host INIT in the same cycle
  logic                                         seq_init;
  logic [SCALE_W-1:0]                           seq_scale;
  logic [ALPHA_W-1:0]                           seq_alpha;
  logic [BETA_W-1:0]                            seq_beta;

  // Table readback
  logic [ENTRIES-1:0][LEVEL_ACC_W-1:0]          entry;

  modport regs(
      output wr,
      output wr_index,
      output wr_data,
      output wr_bytes,
      output init,
      output freeze,
      output step,
      output init_scale,
      output init_alpha,
      output init_beta,
      input entry
  );

  modport est(
      input wr,
      input wr_index,
      input wr_data,
      input wr_bytes,
      input init,
      input freeze,
      input step,
      input init_scale,
      input init_alpha,
      input init_beta,
      input seq_init,
      input seq_scale,
      input seq_alpha,
      input seq_beta,
      output entry
  );

  modport seq(output seq_init, output seq_scale, output seq_alpha, output seq_beta);

endinterface
