# =============================================================================
# m115.eqy : reset value of the beta rise flag
# =============================================================================
# The mutant resets beta_rise_q to 1. The flag is loaded in every cycle after
# the reset, and in the first one mode_q is 0, so the lane is either in slicer
# mode, which clears the beta accumulator, or in its first cycle of MLSE mode,
# which loads it, and alpha_moving blocks the pulls and the product steps.
# Both designs start from their reset state. beta_rise_q, alpha_moving and
# first_mlse are unmatched, and mode_q is amended into every partition, so abc
# pdr sees that the two flags differ only while mode_q is 0.

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/adapt/dm_adapt_target.sv --top dm_adapt_target -G STATES=8
prep -top dm_adapt_target
flatten
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 3 -n 3 -w

[gate]
read_slang rtl/pkg/dm_pkg.sv build/mutants/m115/rtl/adapt/dm_adapt_target.sv --top dm_adapt_target -G STATES=8
prep -top dm_adapt_target
flatten
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 3 -n 3 -w

# Every register and net by name, except these
[match *]
gold-nomatch /^g_beta\.beta_rise_q$/
gold-nomatch /^(alpha_moving|first_mlse)$/

[partition *]
amend /^mode_q$/ /.*/

[strategy sby]
use sby
engine abc pdr
