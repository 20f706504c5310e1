// =============================================================================
// files.f : RAM wrapper unit test sources, macro tiling on
// =============================================================================
+define+DM_ASAP7_MACROS
rtl/common/fakeregfile_64x64.sv
rtl/common/dm_ram_1r1w.sv
dv/unit/ram_1r1w/tb_ram_1r1w.sv
