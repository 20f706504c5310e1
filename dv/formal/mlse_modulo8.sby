[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G STATES=8 --top dm_mlse_modulo_formal dm_pkg.sv dm_mlse_acs.sv dm_mlse_modulo_formal.sv
prep -top dm_mlse_modulo_formal

[files]
../../rtl/pkg/dm_pkg.sv
../../rtl/mlse/dm_mlse_acs.sv
dm_mlse_modulo_formal.sv
