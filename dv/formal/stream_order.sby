[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top dm_stream_order_formal dm_pkg.sv dm_beat_if.sv dm_csr_if.sv dm_stream_out.sv dm_stream_order_formal.sv
prep -top dm_stream_order_formal

[files]
../../rtl/pkg/dm_pkg.sv
../../rtl/if/dm_beat_if.sv
../../rtl/if/dm_csr_if.sv
../../rtl/stream/dm_stream_out.sv
dm_stream_order_formal.sv
