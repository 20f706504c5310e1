// =============================================================================
// files.f : eight-state MLSE unit testbench sources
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
dv/unit/mlse8/tb_mlse8.sv
dv/unit/mlse8/mlse8_dpi.c
dv/model/dm_bt_mlse8.c
dv/model/dm_bt_mlse.c
dv/model/dm_chan.c
