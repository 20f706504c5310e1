// =============================================================================
// dm_csr_if.sv : register file configuration and status toward the units
// =============================================================================

interface dm_csr_if;

  import dm_pkg::*;

  // Control (unshadowed)
  logic                  lane_en;
  logic                  out_en;
  logic                  locked;        // link lock as seen by the stream
  los_cfg_t              los_cfg;
  logic                  prbs_clear;    // pulse
  logic                  drop_clear;    // pulse

  // Active copies of shadowed fields, changed one cycle after the apply
  ingress_cfg_t          ingress_cfg;
  slicer_cfg_t           slicer_cfg;
  decoder_cfg_t          decoder_cfg;
  logic                  path_mlse;
  mlse_cfg_t             mlse_cfg;

  // MLSE control (unshadowed) and counters
  logic                  mlse_en;
  logic                  mlse_clear;    // pulse
  logic [COUNT_W-1:0]    mlse_merges;
  logic [COUNT_W-1:0]    mlse_vectors;

  // Status
  logic                  los;
  logic                  prbs_locked;
  logic [COUNT_W-1:0]    prbs_errors;
  logic [COUNT_W-1:0]    prbs_beats;
  logic [OUT_OCC_W-1:0]  out_occupancy;
  logic [COUNT_W-1:0]    out_drops;
  logic                  out_drop;      // pulse, a beat met a full FIFO
  logic                  out_active;    // beats are being written

  modport regs(
      output lane_en,
      output out_en,
      output locked,
      output los_cfg,
      output prbs_clear,
      output drop_clear,
      output ingress_cfg,
      output slicer_cfg,
      output decoder_cfg,
      output path_mlse,
      output mlse_cfg,
      output mlse_en,
      output mlse_clear,
      input mlse_merges,
      input mlse_vectors,
      input los,
      input prbs_locked,
      input prbs_errors,
      input prbs_beats,
      input out_occupancy,
      input out_drops,
      input out_drop,
      input out_active
  );

  modport ingress(input ingress_cfg, input los_cfg, output los);

  modport slicer(input slicer_cfg, input path_mlse);

  modport seq(input lane_en, input los, input prbs_locked, input mlse_en, input slicer_cfg);

  modport mlse(
      input mlse_cfg,
      input mlse_en,
      input mlse_clear,
      output mlse_merges,
      output mlse_vectors
  );

  modport decoder(
      input decoder_cfg,
      input prbs_clear,
      output prbs_locked,
      output prbs_errors,
      output prbs_beats
  );

  modport stream(
      input lane_en,
      input out_en,
      input locked,
      input drop_clear,
      output out_occupancy,
      output out_drops,
      output out_drop,
      output out_active
  );

endinterface
