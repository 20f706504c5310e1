# =============================================================================
# m017.eqy : PRBS31 run flag, mutant against the original
# =============================================================================

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/decoder/dm_adder_tree.sv rtl/decoder/dm_prbs31_check.sv --top dm_prbs31_check -G BITS=64
prep -top dm_prbs31_check

[gate]
read_slang rtl/pkg/dm_pkg.sv rtl/decoder/dm_adder_tree.sv build/mutants/m017/rtl/decoder/dm_prbs31_check.sv --top dm_prbs31_check -G BITS=64
prep -top dm_prbs31_check

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
