-y rtl/ffe
-y rtl/common
+libext+.sv
rtl/pkg/dm_pkg.sv
rtl/pkg/dm_preset_pkg.sv
rtl/if/dm_sample_if.sv
rtl/if/dm_ffe_if.sv
rtl/if/dm_coef_host_if.sv
rtl/if/dm_coef_if.sv
rtl/ffe/dm_ffe.sv
rtl/checkers/dm_ffe_checker.sv
rtl/checkers/dm_ffe_checker_bind.sv
dv/unit/ffe/tb_ffe.sv
dv/unit/ffe/ffe_dpi.c
dv/model/dm_bt.c
dv/model/dm_bt_regs.c
dv/model/dm_bt_mlse.c
dv/model/dm_bt_mlse8.c
dv/model/dm_bt_level.c
dv/model/dm_bt_loops.c
dv/model/dm_bt_tical.c
dv/model/dm_bt_monitor.c
