// =============================================================================
// files.f : transmit FFE and predistortion unit testbench sources
// =============================================================================
rtl/pkg/dm_pkg.sv
rtl/pkg/dm_tx_pkg.sv
rtl/if/dm_tx_csr_if.sv
rtl/if/dm_tx_sym_if.sv
rtl/if/dm_tx_y_if.sv
rtl/if/dm_tx_code_if.sv
rtl/tx/dm_tx_ffe_window.sv
rtl/tx/dm_tx_ffe_position.sv
rtl/tx/dm_tx_ffe_group.sv
rtl/tx/dm_tx_ffe.sv
rtl/tx/dm_tx_predist_position.sv
rtl/tx/dm_tx_predist_group.sv
rtl/tx/dm_tx_predist.sv
dv/unit/tx_predist/tb_tx_predist.sv
