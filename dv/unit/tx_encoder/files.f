// =============================================================================
// files.f : transmit encoder unit testbench sources
// =============================================================================
rtl/pkg/dm_pkg.sv
rtl/pkg/dm_tx_pkg.sv
rtl/if/dm_tx_csr_if.sv
rtl/if/dm_tx_slot_if.sv
rtl/if/dm_tx_sym_if.sv
rtl/tx/dm_tx_prbs.sv
rtl/tx/dm_tx_encoder.sv
dv/unit/tx_encoder/tb_tx_encoder.sv
