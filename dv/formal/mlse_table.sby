[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top dm_mlse_table_formal dm_pkg.sv dm_ffe_if.sv dm_level_if.sv dm_csr_if.sv dm_decision_if.sv dm_mlse_bm_stub.sv dm_mlse_acs_stub.sv dm_mlse_stage.sv dm_mlse_traceback_stub.sv dm_mlse_block.sv dm_mlse.sv dm_mlse_table_formal.sv
prep -top dm_mlse_table_formal
memory_map
opt_clean

[files]
../../rtl/pkg/dm_pkg.sv
../../rtl/if/dm_ffe_if.sv
../../rtl/if/dm_level_if.sv
../../rtl/if/dm_csr_if.sv
../../rtl/if/dm_decision_if.sv
dm_mlse_bm_stub.sv
dm_mlse_acs_stub.sv
../../rtl/mlse/dm_mlse_stage.sv
dm_mlse_traceback_stub.sv
../../rtl/mlse/dm_mlse_block.sv
../../rtl/mlse/dm_mlse.sv
dm_mlse_table_formal.sv
