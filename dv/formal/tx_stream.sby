[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top dm_tx_stream_formal dm_pkg.sv dm_tx_pkg.sv dm_tx_csr_if.sv dm_tx_slot_if.sv dm_tx_sym_if.sv dm_tx_stream_in.sv dm_tx_prbs.sv dm_tx_encoder.sv dm_tx_stream_formal.sv
prep -top dm_tx_stream_formal

[files]
../../rtl/pkg/dm_pkg.sv
../../rtl/pkg/dm_tx_pkg.sv
../../rtl/if/dm_tx_csr_if.sv
../../rtl/if/dm_tx_slot_if.sv
../../rtl/if/dm_tx_sym_if.sv
../../rtl/tx/dm_tx_stream_in.sv
../../rtl/tx/dm_tx_prbs.sv
../../rtl/tx/dm_tx_encoder.sv
dm_tx_stream_formal.sv
