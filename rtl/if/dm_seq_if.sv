// =============================================================================
// dm_seq_if.sv : link sequencer controls toward the loops and data path
// =============================================================================

interface dm_seq_if;

  import dm_pkg::*;

  logic               active;       // sequencer not disabled, owns the loops
  seq_state_e         state;
  logic               locked;       // link locked
  logic               acq_start;    // pulse, first cycle of wait for signal
  logic               cdr_run;      // clock recovery updates allowed
  logic               cdr_late;     // clock recovery and lock test read the late tap
  logic               cdr_hold;     // detector taken as 0, loop on its integrator
  logic               track_gains;  // tracking gains instead of acquisition gains
  logic               adapt_allow;  // adaptation allowed (also drives adapt_enable)
  logic               mlse_mode;    // target alpha in use and adapting
  logic               mlse_en;      // MLSE on
  logic               path_mlse;    // path select request
  logic               freq_preset;  // pulse, load the frequency integrator
  logic               rank;         // preset ranking, phase stepped, no updates
  logic [FREQ_W-1:0]  freq_bin;     // signed frequency integrator preset
  logic               scale_load;   // load L from scale_init
  logic [SCALE_W-1:0] scale_init;

  modport seq(
      output active,
      output state,
      output locked,
      output acq_start,
      output cdr_run,
      output cdr_late,
      output cdr_hold,
      output track_gains,
      output adapt_allow,
      output mlse_mode,
      output mlse_en,
      output path_mlse,
      output freq_preset,
      output rank,
      output freq_bin,
      output scale_load,
      output scale_init
  );

  modport unit(
      input active,
      input state,
      input locked,
      input acq_start,
      input cdr_run,
      input cdr_late,
      input cdr_hold,
      input track_gains,
      input adapt_allow,
      input mlse_mode,
      input mlse_en,
      input path_mlse,
      input freq_preset,
      input rank,
      input freq_bin,
      input scale_load,
      input scale_init
  );

endinterface
