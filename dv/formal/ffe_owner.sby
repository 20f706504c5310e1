[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top dm_ffe_owner_formal dm_pkg.sv dm_preset_pkg.sv dm_coef_host_if.sv dm_coef_if.sv dm_ffe_coef.sv dm_ffe_owner_formal.sv
prep -top dm_ffe_owner_formal

[files]
../../rtl/pkg/dm_pkg.sv
../../rtl/pkg/dm_preset_pkg.sv
../../rtl/if/dm_coef_host_if.sv
../../rtl/if/dm_coef_if.sv
../../rtl/ffe/dm_ffe_coef.sv
dm_ffe_owner_formal.sv
