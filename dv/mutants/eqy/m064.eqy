# =============================================================================
# m064.eqy : reset value of the calibration product-valid stage
# =============================================================================
# The mutant holds product_valid_q high through rst_n, so it writes zero steps
# into the step arrays during the reset and in the first cycle after it, and
# step_valid_q is high one cycle later. Every processing pass writes the steps
# of every slice before its commit reads them. The harness holds the engine
# alone with the measurement inputs free, and both designs start from their
# reset state. product_valid_q, step_valid_q, the three step arrays and the
# logic between them and the correction state are unmatched. The pass
# registers and the update enables are amended into the partitions of the
# correction state and of the common-mode totals, so each slice partition
# sees the whole pass from the counter, and abc pdr proves every partition
# without a depth bound.
#
# The harness stretches every reset to at least three cycles. A reset of one
# or two cycles that starts on the first sum-pass step makes the mutant clear
# the common-mode totals where the original keeps them, and that case is not
# proved. The next sum pass restarts the totals before the commit reads the
# mean, but with the totals unmatched the proof must show the two products of
# the mean multiplier equal. Neither abc pdr nor k-induction to depth 40 with
# bitwuzla, yices or z3 finished one slice of that, the longest run being
# stopped after about 17 minutes.

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/tical/dm_tical_pkg.sv rtl/if/dm_tical_csr_if.sv rtl/tical/dm_tical_engine.sv dv/mutants/eqy/eq_tical_engine_top.sv --top eq_tical_engine_top
prep -top eq_tical_engine_top
flatten
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 3 -n 3 -w
setundef -zero -init w:u_engine.*_mean_product_q
setundef -zero w:u_engine.*_mean_product_q %ci8 t:$bmux %i

[gate]
read_slang rtl/pkg/dm_pkg.sv rtl/tical/dm_tical_pkg.sv rtl/if/dm_tical_csr_if.sv build/mutants/m064/rtl/tical/dm_tical_engine.sv dv/mutants/eqy/eq_tical_engine_top.sv --top eq_tical_engine_top
prep -top eq_tical_engine_top
flatten
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 3 -n 3 -w
setundef -zero -init w:u_engine.*_mean_product_q
setundef -zero w:u_engine.*_mean_product_q %ci8 t:$bmux %i

# Every register and net by name, except these
[match *]
gold-nomatch /^(engine_rst_n|u_engine\.rst_n)$/
gold-nomatch /^u_engine\.(product_valid_q|step_valid_q|offset_steps_q|gain_steps_q|trim_steps_q)$/
gold-nomatch /^u_engine\.g_state\[\d+\]\.(offset_next|gain_next|trim_next|load)$/
gold-nomatch /^u_engine\.(commit|head_slice|restart|sum_pass|total_restart|load_window|snapshot)$/
gold-nomatch /^u_engine\.(offset|gain|skew)_mask$/

# One partition per word, except one per slice of the correction state
[collect *]
join /^(?!(gain|offset|trim)_state$).*$/

[partition *]
amend /^(reset_hold_q|u_engine\.(processing_q|step_q|read_valid_q|read_slice_q|product_slice_q|step_slice_q|offset_en_q|gain_en_q|skew_en_q))$/ /^((gain|offset|trim)_state|u_engine\.(gain|trim)_total_q)$/

# The mean products are compared without X propagation, because the
# propagated multiplier in the original cannot be matched to the plain one in
# the mutant. For this both designs give the products a power-up value of
# zero and read the reciprocal table past its 33 entries as zero, an index
# the slice counts never reach.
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
