# =============================================================================
# m006.eqy : reset value of the pending gap bit
# =============================================================================
# Both designs start from their reset state (sim -w), only the ports are
# matched, and abc pdr proves every output equal in every reachable state.

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/if/dm_beat_if.sv rtl/if/dm_csr_if.sv rtl/stream/dm_stream_out.sv dv/mutants/eqy/eq_stream_top.sv --top eq_stream_top 
prep -top eq_stream_top
flatten
async2sync
setundef -undriven -zero
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang rtl/pkg/dm_pkg.sv rtl/if/dm_beat_if.sv rtl/if/dm_csr_if.sv build/mutants/m006/rtl/stream/dm_stream_out.sv dv/mutants/eqy/eq_stream_top.sv --top eq_stream_top 
prep -top eq_stream_top
flatten
async2sync
setundef -undriven -zero
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match beat_valid
gold-match beat_mlse
gold-match beat_data
gold-match beat_rel
gold-match lane_en
gold-match out_en
gold-match locked
gold-match drop_clear
gold-match tready
gold-match tvalid
gold-match tdata
gold-match tuser
gold-match occupancy
gold-match drops
gold-match drop
gold-match active

[strategy sby]
use sby
engine abc pdr
