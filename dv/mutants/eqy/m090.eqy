# =============================================================================
# m090.eqy : reset value of the first precoding term stage
# =============================================================================
# Both designs start from their reset state and are read through a flat-port
# harness at width 32. Every register and port is matched except terms_1,
# the register whose reset value the mutant changes.

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/pkg/dm_tx_pkg.sv rtl/if/dm_tx_csr_if.sv rtl/if/dm_tx_slot_if.sv rtl/if/dm_tx_sym_if.sv rtl/tx/dm_tx_prbs.sv rtl/tx/dm_tx_encoder.sv dv/mutants/eqy/eq_tx_encoder_top.sv --top eq_tx_encoder_top -G LANES=32
prep -top eq_tx_encoder_top
flatten
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang rtl/pkg/dm_pkg.sv rtl/pkg/dm_tx_pkg.sv rtl/if/dm_tx_csr_if.sv rtl/if/dm_tx_slot_if.sv rtl/if/dm_tx_sym_if.sv rtl/tx/dm_tx_prbs.sv build/mutants/m090/rtl/tx/dm_tx_encoder.sv dv/mutants/eqy/eq_tx_encoder_top.sv --top eq_tx_encoder_top -G LANES=32
prep -top eq_tx_encoder_top
flatten
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[match *]
gold-nomatch u_encoder.terms_1

[strategy sby]
use sby
engine abc pdr
