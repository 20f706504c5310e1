// =============================================================================
// dm_tx_csr_if.sv : transmit register file to the data path
// =============================================================================

interface dm_tx_csr_if;

  // Lane runs: LANE_EN and both resets high, this cycle
  logic                                   run;

  // Applied shadowed fields, taken by the stream input with each slot
  dm_tx_pkg::tx_source_e                     source;
  logic                                   precode;

  // Taken by the encoder one cycle after the slot, so a write in cycle t
  // reaches slot t + 1 like every other field
  logic [dm_tx_pkg::TX_PATTERN_W-1:0]        pattern;
  logic [dm_tx_pkg::PRBS_ORDER-1:0]          seed;

  // Active banks, used by slot v in cycles v + TX_FFE_COMMIT_LAG and
  // v + TX_PD_COMMIT_LAG
  dm_tx_pkg::tx_ffe_set_t                    ffe_set;
  dm_tx_pkg::pd_table_t                      pd_table;

  // Stream events of slot v, in cycle v + 1
  logic                                   underflow;
  logic                                   started;

  modport regs(
      output run,
      output source,
      output precode,
      output pattern,
      output seed,
      output ffe_set,
      output pd_table,
      input  underflow,
      input  started
  );

  modport stream(
      input  run,
      input  source,
      input  precode,
      output underflow,
      output started
  );

  modport encoder(input run, input pattern, input seed);
  modport ffe(input run, input ffe_set);
  modport predist(input run, input pd_table);
  modport out(input run);

endinterface
