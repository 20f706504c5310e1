# =============================================================================
# m002.eqy : reset value of a PRBS31 count stage
# =============================================================================
# Both designs start from their reset state (sim -w), only the ports are
# matched, and abc pdr proves every output equal in every reachable state.

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/decoder/dm_adder_tree.sv rtl/decoder/dm_prbs31_check.sv --top dm_prbs31_check -G BITS=32
prep -top dm_prbs31_check
flatten
async2sync
setundef -undriven -zero
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang rtl/pkg/dm_pkg.sv rtl/decoder/dm_adder_tree.sv build/mutants/m002/rtl/decoder/dm_prbs31_check.sv --top dm_prbs31_check -G BITS=32
prep -top dm_prbs31_check
flatten
async2sync
setundef -undriven -zero
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match in_valid
gold-match in_data
gold-match in_enable
gold-match in_burst
gold-match clear
gold-match locked
gold-match errors
gold-match beats

[strategy sby]
use sby
engine abc pdr
