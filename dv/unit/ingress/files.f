// =============================================================================
// files.f : ingress unit test sources
// =============================================================================
rtl/pkg/dm_pkg.sv
rtl/if/dm_sample_if.sv
rtl/if/dm_csr_if.sv
rtl/if/dm_cal_if.sv
rtl/ingress/dm_ingress_correct.sv
rtl/ingress/dm_ingress_los.sv
rtl/ingress/dm_ingress.sv
rtl/checkers/dm_ingress_checker.sv
rtl/checkers/dm_ingress_bind.sv
dv/unit/ingress/tb_ingress.sv
