[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top dm_tx_ffe_set_formal dm_pkg.sv dm_tx_pkg.sv dm_tx_csr_if.sv dm_tx_sym_if.sv dm_tx_y_if.sv dm_tx_ffe_window.sv dm_tx_ffe_position.sv dm_tx_ffe_group.sv dm_tx_ffe.sv dm_tx_ffe_set_formal.sv
prep -top dm_tx_ffe_set_formal

[files]
../../rtl/pkg/dm_pkg.sv
../../rtl/pkg/dm_tx_pkg.sv
../../rtl/if/dm_tx_csr_if.sv
../../rtl/if/dm_tx_sym_if.sv
../../rtl/if/dm_tx_y_if.sv
../../rtl/tx/dm_tx_ffe_window.sv
../../rtl/tx/dm_tx_ffe_position.sv
../../rtl/tx/dm_tx_ffe_group.sv
../../rtl/tx/dm_tx_ffe.sv
dm_tx_ffe_set_formal.sv
