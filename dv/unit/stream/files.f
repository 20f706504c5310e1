// =============================================================================
// files.f : stream unit testbench sources
// =============================================================================
rtl/pkg/dm_pkg.sv
rtl/if/dm_beat_if.sv
rtl/if/dm_csr_if.sv
rtl/stream/dm_stream_out.sv
rtl/checkers/dm_stream_checker.sv
dv/unit/stream/tb_stream.sv
