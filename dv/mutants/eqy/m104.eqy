# =============================================================================
# m104.eqy : reset value of the trim mean register
# =============================================================================
# The mutant resets trim_mean_q to all ones. The register is loaded from the
# mean product in every cycle after the reset, and only a commit reads it,
# which comes at the end of a processing pass, long after the first cycle. The
# harness holds the engine alone with the measurement inputs free, and both
# designs start from their reset state. trim_mean_q and the trim_next nets it
# feeds are unmatched, and the pass registers are amended into the partitions
# of the correction state, so abc pdr sees that no commit falls in the first
# cycle after a reset.

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/tical/dm_tical_pkg.sv rtl/if/dm_tical_csr_if.sv rtl/tical/dm_tical_engine.sv dv/mutants/eqy/eq_tical_engine_top.sv --top eq_tical_engine_top
prep -top eq_tical_engine_top
flatten
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 3 -n 3 -w
setundef -zero -init w:u_engine.*_mean_product_q
setundef -zero w:u_engine.*_mean_product_q %ci8 t:$bmux %i

[gate]
read_slang rtl/pkg/dm_pkg.sv rtl/tical/dm_tical_pkg.sv rtl/if/dm_tical_csr_if.sv build/mutants/m104/rtl/tical/dm_tical_engine.sv dv/mutants/eqy/eq_tical_engine_top.sv --top eq_tical_engine_top
prep -top eq_tical_engine_top
flatten
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 3 -n 3 -w
setundef -zero -init w:u_engine.*_mean_product_q
setundef -zero w:u_engine.*_mean_product_q %ci8 t:$bmux %i

# Every register and net by name, except these
[match *]
gold-nomatch /^(engine_rst_n|u_engine\.rst_n)$/
gold-nomatch /^u_engine\.trim_mean_q$/
gold-nomatch /^u_engine\.g_state\[\d+\]\.trim_next$/
gold-nomatch /^u_engine\.g_state\[\d+\]\.load$/
gold-nomatch /^u_engine\.(commit|head_slice|restart|sum_pass|total_restart|load_window|snapshot)$/

# One partition per word, except one per slice of the correction state
[collect *]
join /^(?!(gain|offset|trim)_state$).*$/

[partition *]
amend /^(reset_hold_q|u_engine\.(processing_q|step_q|read_valid_q|read_slice_q|product_slice_q|step_slice_q|offset_en_q|gain_en_q|skew_en_q))$/ /^((gain|offset|trim)_state|u_engine\.(gain|trim)_total_q)$/

# The mean products are compared without X propagation, as in m064.eqy.
[strategy multiplier]
use sby
apply eq_tical_engine_top.u_engine.gain_mean_product_q
apply eq_tical_engine_top.u_engine.trim_mean_product_q
xprop off
engine abc pdr

[strategy sby]
use sby
noapply eq_tical_engine_top.u_engine.gain_mean_product_q
noapply eq_tical_engine_top.u_engine.trim_mean_product_q
engine abc pdr
