// =============================================================================
// dm_lane_sva.f : bound checker modules and their binds
// =============================================================================
rtl/checkers/dm_ingress_checker.sv
rtl/checkers/dm_ingress_bind.sv
rtl/checkers/dm_ffe_checker.sv
rtl/checkers/dm_ffe_checker_bind.sv
rtl/checkers/dm_decoder_checker.sv
rtl/checkers/dm_stream_checker.sv
rtl/checkers/dm_path_select_checker.sv
rtl/checkers/dm_slicer_delay_checker.sv
rtl/checkers/dm_slicer_delay_bind.sv
rtl/checkers/dm_mlse_checker.sv
rtl/checkers/dm_mlse_stage_checker.sv
rtl/checkers/dm_mlse_bind.sv
rtl/checkers/dm_level_checker.sv
rtl/checkers/dm_level_bind.sv
rtl/checkers/dm_cdr_checker.sv
rtl/checkers/dm_cdr_bind.sv
rtl/checkers/dm_adapt_checker.sv
rtl/checkers/dm_adapt_bind.sv
rtl/checkers/dm_seq_checker.sv
rtl/checkers/dm_seq_bind.sv
rtl/checkers/dm_tical_checker.sv
rtl/checkers/dm_tical_bind.sv
rtl/checkers/dm_monitor_checker.sv
rtl/checkers/dm_monitor_bind.sv
rtl/checkers/dm_regs_checker.sv
rtl/checkers/dm_regs_bind.sv
rtl/checkers/dm_lane_checker.sv
rtl/checkers/dm_lane_bind.sv
