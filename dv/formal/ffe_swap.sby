[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top dm_ffe_swap_formal dm_pkg.sv dm_preset_pkg.sv dm_sample_if.sv dm_ffe_if.sv dm_coef_host_if.sv dm_coef_if.sv dm_ffe_compress42.sv dm_ffe_round.sv dm_ffe_recode.sv dm_ffe_multiples.sv dm_ffe_window.sv dm_ffe_slice_stub.sv dm_ffe_coef.sv dm_ffe.sv dm_ffe_swap_formal.sv
prep -top dm_ffe_swap_formal

[files]
../../rtl/pkg/dm_pkg.sv
../../rtl/pkg/dm_preset_pkg.sv
../../rtl/if/dm_sample_if.sv
../../rtl/if/dm_ffe_if.sv
../../rtl/if/dm_coef_host_if.sv
../../rtl/if/dm_coef_if.sv
../../rtl/ffe/dm_ffe_compress42.sv
../../rtl/ffe/dm_ffe_round.sv
../../rtl/ffe/dm_ffe_recode.sv
../../rtl/ffe/dm_ffe_multiples.sv
../../rtl/ffe/dm_ffe_window.sv
dm_ffe_slice_stub.sv
../../rtl/ffe/dm_ffe_coef.sv
../../rtl/ffe/dm_ffe.sv
dm_ffe_swap_formal.sv
