# =============================================================================
# m014.eqy : slicer saturation bound
# =============================================================================
# Both designs start from their reset state (sim -w), only the ports are
# matched, and abc pdr proves every output equal in every reachable state.

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/slicer/dm_slicer_core.sv --top dm_slicer_core -G LANES=2
prep -top dm_slicer_core
flatten
async2sync
setundef -undriven -zero
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang rtl/pkg/dm_pkg.sv build/mutants/m014/rtl/slicer/dm_slicer_core.sv --top dm_slicer_core -G LANES=2
prep -top dm_slicer_core
flatten
async2sync
setundef -undriven -zero
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[match *]
nodefault
gold-match clk
gold-match rst_n
gold-match cfg
gold-match in_valid
gold-match in_y
gold-match out_valid
gold-match out_y
gold-match out_sym
gold-match out_rel

[strategy sby]
use sby
engine abc pdr
