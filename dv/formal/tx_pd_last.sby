[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G POSITION=31 --top dm_tx_pd_table_formal dm_pkg.sv dm_tx_pkg.sv dm_tx_csr_if.sv dm_tx_y_if.sv dm_tx_code_if.sv dm_tx_predist_position.sv dm_tx_predist_group.sv dm_tx_predist.sv dm_tx_pd_table_formal.sv
prep -top dm_tx_pd_table_formal

[files]
../../rtl/pkg/dm_pkg.sv
../../rtl/pkg/dm_tx_pkg.sv
../../rtl/if/dm_tx_csr_if.sv
../../rtl/if/dm_tx_y_if.sv
../../rtl/if/dm_tx_code_if.sv
../../rtl/tx/dm_tx_predist_position.sv
../../rtl/tx/dm_tx_predist_group.sv
../../rtl/tx/dm_tx_predist.sv
dm_tx_pd_table_formal.sv
