[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top dm_path_select_formal dm_pkg.sv dm_path_select.sv dm_path_select_formal.sv
prep -top dm_path_select_formal

[files]
../../rtl/pkg/dm_pkg.sv
../../rtl/slicer/dm_path_select.sv
dm_path_select_formal.sv
