// =============================================================================
// files.f : monitor unit testbench sources
// =============================================================================
rtl/pkg/dm_pkg.sv
rtl/monitor/dm_monitor_pkg.sv
rtl/if/dm_decision_if.sv
rtl/if/dm_target_if.sv
rtl/if/dm_monitor_csr_if.sv
rtl/common/dm_ram_1r1w.sv
rtl/decoder/dm_adder_tree.sv
rtl/monitor/dm_monitor_log2.sv
rtl/monitor/dm_monitor_hist.sv
rtl/monitor/dm_monitor_snr.sv
rtl/monitor/dm_monitor_compare.sv
rtl/monitor/dm_monitor_counters.sv
rtl/monitor/dm_monitor.sv
rtl/checkers/dm_monitor_checker.sv
rtl/checkers/dm_monitor_bind.sv
dv/unit/monitor/tb_monitor.sv
