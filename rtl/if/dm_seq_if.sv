// =============================================================================
// dm_seq_if.sv : link sequencer controls toward the loops and data path
// =============================================================================

interface dm_seq_if;

  import dm_pkg::*;

  logic              locked;      // link locked
  logic              relock;      // pulse, a relock starts
  logic              late_tap;    // CDR reads the late tap (after MLSE enable)
  logic              track_gains; // tracking gains instead of acquisition gains
  logic              adapt_run;   // FFE training or locked
  logic              mlse_en;     // MLSE clock enabled
  logic              path_mlse;   // path select request
  logic              freq_preset; // pulse, load the frequency integrator
  logic [FREQ_W-1:0] freq_bin;    // signed frequency integrator preset

  modport seq(
      output locked,
      output relock,
      output late_tap,
      output track_gains,
      output adapt_run,
      output mlse_en,
      output path_mlse,
      output freq_preset,
      output freq_bin
  );

  modport unit(
      input locked,
      input relock,
      input late_tap,
      input track_gains,
      input adapt_run,
      input mlse_en,
      input path_mlse,
      input freq_preset,
      input freq_bin
  );

endinterface
