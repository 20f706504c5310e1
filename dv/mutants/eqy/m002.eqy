# =============================================================================
# m002.eqy : reset value of the PRBS31 count stage
# =============================================================================
# Both designs start from their reset state. Every register is matched except
# count_3, and valid_3 is pulled into the partition that reads count_3, so the
# proof sees that count_3 is only used while valid_3 is high. The checker is
# read at 64 bits (two groups) to keep the run short.

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/decoder/dm_adder_tree.sv rtl/decoder/dm_prbs31_check.sv --top dm_prbs31_check -G BITS=64
prep -top dm_prbs31_check
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang rtl/pkg/dm_pkg.sv rtl/decoder/dm_adder_tree.sv build/mutants/m002/rtl/decoder/dm_prbs31_check.sv --top dm_prbs31_check -G BITS=64
prep -top dm_prbs31_check
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[match *]
nodefault
gold-match /^(clk|rst_n|in_valid|in_data|in_enable|in_burst|clear|locked|errors|beats)$/
gold-match /^(history|valid_1|enable_1|burst_1|data_1|dirty_1|reference)$/
gold-match /^(valid_2|enable_2|burst_2|clean_2|wrong_2|valid_3|enable_3|clean_3|burst_3)$/
gold-match /^(lock_state|run_state|checked_4|count_4)$/

[collect *]
bind valid_3

[strategy sby]
use sby
engine abc pdr
