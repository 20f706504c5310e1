// =============================================================================
// dm_tx_lane.f : synthesizable transmit lane sources in compile order
// =============================================================================
rtl/pkg/dm_pkg.sv
rtl/pkg/dm_tx_pkg.sv
rtl/if/dm_tx_csr_if.sv
rtl/if/dm_tx_slot_if.sv
rtl/if/dm_tx_sym_if.sv
rtl/if/dm_tx_y_if.sv
rtl/if/dm_tx_code_if.sv
rtl/tx/dm_tx_stream_in.sv
rtl/tx/dm_tx_prbs.sv
rtl/tx/dm_tx_encoder.sv
rtl/tx/dm_tx_ffe_window.sv
rtl/tx/dm_tx_ffe_position.sv
rtl/tx/dm_tx_ffe_group.sv
rtl/tx/dm_tx_ffe.sv
rtl/tx/dm_tx_predist_position.sv
rtl/tx/dm_tx_predist_group.sv
rtl/tx/dm_tx_predist.sv
rtl/tx/dm_tx_out.sv
rtl/tx/dm_tx_regs_bank.sv
rtl/tx/dm_tx_regs.sv
rtl/tx/dm_tx_lane.sv
