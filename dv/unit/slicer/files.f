// =============================================================================
// files.f : slicer unit testbench sources
// =============================================================================
rtl/pkg/dm_pkg.sv
rtl/if/dm_ffe_if.sv
rtl/if/dm_csr_if.sv
rtl/if/dm_target_if.sv
rtl/if/dm_decision_if.sv
rtl/common/dm_ram_1r1w.sv
rtl/slicer/dm_slicer_core.sv
rtl/slicer/dm_slicer_delay.sv
rtl/slicer/dm_path_select.sv
rtl/slicer/dm_slicer.sv
rtl/checkers/dm_path_select_checker.sv
rtl/checkers/dm_slicer_delay_checker.sv
rtl/checkers/dm_slicer_delay_bind.sv
dv/unit/slicer/tb_slicer.sv
