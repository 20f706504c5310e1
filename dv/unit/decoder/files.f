// =============================================================================
// files.f : decoder unit testbench sources
// =============================================================================
rtl/pkg/dm_pkg.sv
rtl/if/dm_decision_if.sv
rtl/if/dm_csr_if.sv
rtl/if/dm_beat_if.sv
rtl/decoder/dm_adder_tree.sv
rtl/decoder/dm_prbs31_check.sv
rtl/decoder/dm_decoder.sv
rtl/checkers/dm_decoder_checker.sv
dv/unit/decoder/tb_decoder.sv
