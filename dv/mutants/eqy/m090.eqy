# =============================================================================
# m090.eqy : reset value of the first precoding term stage
# =============================================================================
# Both designs start from their reset state and are read through a flat-port
# harness at width 32. The harness shows the symbols of an invalid slot as 0,
# because the FFE takes every symbol of such a slot as level 0, so a
# difference there cannot reach the DAC. Only the ports and the registers
# outside the term, partial sum and valid stages are matched, and sym_valid is
# bound into the partitions that read it, so the induction sees the valid bit
# that goes with each stage. k-induction at depth 8 covers the three stages.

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
nodefault
gold-match /^(clk|rst_n|run|pattern|seed|slot_valid|slot_fill|slot_source|slot_precode|slot_data|sym_valid|sym)$/
gold-match /^u_encoder\.(carry|prbs_previous|precode_1|precode_2|precode_3|u_prbs\.state)$/

[collect *]
bind sym_valid

[strategy sby]
use sby
engine smtbmc yices
depth 8
