// =============================================================================
// dm_tx_lane_sva.f : transmit lane checker modules and their binds
// =============================================================================
rtl/checkers/dm_tx_stream_checker.sv
rtl/checkers/dm_tx_stream_bind.sv
rtl/checkers/dm_tx_commit_checker.sv
rtl/checkers/dm_tx_commit_bind.sv
rtl/checkers/dm_tx_squelch_checker.sv
rtl/checkers/dm_tx_squelch_bind.sv
rtl/checkers/dm_tx_valid_checker.sv
rtl/checkers/dm_tx_valid_bind.sv
rtl/checkers/dm_tx_regs_checker.sv
rtl/checkers/dm_tx_regs_bind.sv
