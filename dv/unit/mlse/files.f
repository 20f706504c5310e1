// =============================================================================
// files.f : MLSE unit testbench sources
// =============================================================================
-y rtl/mlse
-y rtl/common
+libext+.sv
rtl/pkg/dm_pkg.sv
rtl/if/dm_ffe_if.sv
rtl/if/dm_level_if.sv
rtl/if/dm_csr_if.sv
rtl/if/dm_decision_if.sv
rtl/checkers/dm_mlse_checker.sv
rtl/checkers/dm_mlse_stage_checker.sv
rtl/checkers/dm_mlse_bind.sv
dv/unit/mlse/tb_mlse.sv
dv/unit/mlse/mlse_dpi.c
