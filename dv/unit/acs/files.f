// =============================================================================
// files.f : ACS step unit test sources
// =============================================================================
rtl/pkg/dm_pkg.sv
rtl/mlse/dm_mlse_acs.sv
dv/unit/acs/tb_acs.sv
