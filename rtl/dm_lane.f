// =============================================================================
// dm_lane.f : synthesizable lane sources in compile order
// =============================================================================
rtl/pkg/dm_pkg.sv
rtl/pkg/dm_preset_pkg.sv
rtl/tical/dm_tical_pkg.sv
rtl/monitor/dm_monitor_pkg.sv
rtl/if/dm_sample_if.sv
rtl/if/dm_ffe_if.sv
rtl/if/dm_decision_if.sv
rtl/if/dm_beat_if.sv
rtl/if/dm_csr_if.sv
rtl/if/dm_coef_host_if.sv
rtl/if/dm_coef_if.sv
rtl/if/dm_phase_if.sv
rtl/if/dm_cal_if.sv
rtl/if/dm_level_if.sv
rtl/if/dm_level_host_if.sv
rtl/if/dm_seq_if.sv
rtl/if/dm_target_if.sv
rtl/if/dm_loop_csr_if.sv
rtl/if/dm_tical_csr_if.sv
rtl/if/dm_monitor_csr_if.sv
rtl/common/dm_ram_1r1w.sv
rtl/ingress/dm_ingress_correct.sv
rtl/ingress/dm_ingress_los.sv
rtl/ingress/dm_ingress.sv
rtl/ffe/dm_ffe_recode.sv
rtl/ffe/dm_ffe_multiples.sv
rtl/ffe/dm_ffe_compress42.sv
rtl/ffe/dm_ffe_round.sv
rtl/ffe/dm_ffe_slice.sv
rtl/ffe/dm_ffe_window.sv
rtl/ffe/dm_ffe_coef.sv
rtl/ffe/dm_ffe.sv
rtl/level/dm_level_est.sv
rtl/cdr/dm_cdr_tree.sv
rtl/cdr/dm_cdr.sv
rtl/adapt/dm_adapt_window.sv
rtl/adapt/dm_adapt_error.sv
rtl/adapt/dm_adapt_target.sv
rtl/adapt/dm_adapt_taps.sv
rtl/adapt/dm_adapt.sv
rtl/seq/dm_seq_lock.sv
rtl/seq/dm_seq_rank.sv
rtl/seq/dm_seq.sv
rtl/mlse/dm_mlse_bm.sv
rtl/mlse/dm_mlse_acs.sv
rtl/mlse/dm_mlse_stage.sv
rtl/mlse/dm_mlse_traceback.sv
rtl/mlse/dm_mlse_block.sv
rtl/mlse/dm_mlse.sv
rtl/slicer/dm_slicer_core.sv
rtl/slicer/dm_slicer_delay.sv
rtl/slicer/dm_path_select.sv
rtl/slicer/dm_slicer.sv
rtl/decoder/dm_adder_tree.sv
rtl/decoder/dm_prbs31_check.sv
rtl/decoder/dm_decoder.sv
rtl/stream/dm_stream_out.sv
rtl/tical/dm_tical_measure.sv
rtl/tical/dm_tical_engine.sv
rtl/tical/dm_tical.sv
rtl/monitor/dm_monitor_log2.sv
rtl/monitor/dm_monitor_hist.sv
rtl/monitor/dm_monitor_snr.sv
rtl/monitor/dm_monitor_compare.sv
rtl/monitor/dm_monitor_counters.sv
rtl/monitor/dm_monitor.sv
rtl/regs/dm_regs_pkg.sv
rtl/regs/dm_regs_apb.sv
rtl/regs/dm_regs_irq.sv
rtl/regs/dm_regs_coef.sv
rtl/regs/dm_regs_loops.sv
rtl/regs/dm_regs_cal.sv
rtl/regs/dm_regs_monitor.sv
rtl/regs/dm_regs.sv
rtl/top/dm_lane.sv
