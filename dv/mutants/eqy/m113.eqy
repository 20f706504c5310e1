# =============================================================================
# m113.eqy : alpha ramp flag of the dither left on in the beta turn
# =============================================================================
# The mutant drops !to_beta from alpha_dither_ramp, so ramp_q of the target
# also rises while the dither ramps beta. alpha_step, pull_shift and the pull
# size read ramp_q only behind alpha_rise_q or alpha_fall_q, which are both
# low in those cycles, because the dither steps alpha only out of the beta
# turn and the dither mode blocks the error-sign step. The harness is the
# adaptation wrapper at LANES 32 in the eight-state build, and both designs
# start from their reset state. The dither strobes, the turn, the alpha step
# flags and every net that carries ramp_q to the taps are unmatched, so each
# partition holds both flags with their next-state logic, and abc pdr closes
# them without a depth bound. The proof covers width 32 only.

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/pkg/dm_preset_pkg.sv rtl/tical/dm_tical_pkg.sv rtl/monitor/dm_monitor_pkg.sv rtl/if/dm_beat_if.sv rtl/if/dm_cal_if.sv rtl/if/dm_coef_host_if.sv rtl/if/dm_coef_if.sv rtl/if/dm_csr_if.sv rtl/if/dm_decision_if.sv rtl/if/dm_ffe_if.sv rtl/if/dm_level_host_if.sv rtl/if/dm_level_if.sv rtl/if/dm_loop_csr_if.sv rtl/if/dm_monitor_csr_if.sv rtl/if/dm_phase_if.sv rtl/if/dm_sample_if.sv rtl/if/dm_seq_if.sv rtl/if/dm_target_if.sv rtl/if/dm_tical_csr_if.sv rtl/if/dm_tx_code_if.sv rtl/if/dm_tx_csr_if.sv rtl/if/dm_tx_slot_if.sv rtl/if/dm_tx_sym_if.sv rtl/if/dm_tx_y_if.sv  rtl/common/dm_ram_1r1w.sv rtl/adapt/dm_adapt_window.sv rtl/adapt/dm_adapt_error.sv rtl/adapt/dm_adapt_target.sv rtl/adapt/dm_adapt_taps.sv rtl/adapt/dm_adapt.sv syn/dm_adapt_wrap.sv --top dm_adapt_wrap -G LANES=32 -G STATES=8
prep -top dm_adapt_wrap
flatten
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 3 -n 3 -w

[gate]
read_slang rtl/pkg/dm_pkg.sv rtl/pkg/dm_preset_pkg.sv rtl/tical/dm_tical_pkg.sv rtl/monitor/dm_monitor_pkg.sv rtl/if/dm_beat_if.sv rtl/if/dm_cal_if.sv rtl/if/dm_coef_host_if.sv rtl/if/dm_coef_if.sv rtl/if/dm_csr_if.sv rtl/if/dm_decision_if.sv rtl/if/dm_ffe_if.sv rtl/if/dm_level_host_if.sv rtl/if/dm_level_if.sv rtl/if/dm_loop_csr_if.sv rtl/if/dm_monitor_csr_if.sv rtl/if/dm_phase_if.sv rtl/if/dm_sample_if.sv rtl/if/dm_seq_if.sv rtl/if/dm_target_if.sv rtl/if/dm_tical_csr_if.sv rtl/if/dm_tx_code_if.sv rtl/if/dm_tx_csr_if.sv rtl/if/dm_tx_slot_if.sv rtl/if/dm_tx_sym_if.sv rtl/if/dm_tx_y_if.sv  rtl/common/dm_ram_1r1w.sv rtl/adapt/dm_adapt_window.sv rtl/adapt/dm_adapt_error.sv rtl/adapt/dm_adapt_target.sv rtl/adapt/dm_adapt_taps.sv build/mutants/m113/rtl/adapt/dm_adapt.sv syn/dm_adapt_wrap.sv --top dm_adapt_wrap -G LANES=32 -G STATES=8
prep -top dm_adapt_wrap
flatten
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 3 -n 3 -w

# Every register and net by name, except these
[match *]
gold-nomatch /^u_unit\.(alpha_dither_(rise|fall|ramp)|beta_dither_(rise|fall|ramp)|dither_(rise|fall|ramp|mode)|dithering)$/
gold-nomatch /^u_unit\.g_dither_turn\.(to_beta|to_other)$/
gold-nomatch /^u_unit\.u_target\.(ramp_q|alpha_rise_q|alpha_fall_q|alpha_decide|alpha_step|alpha_sum|alpha_up|alpha_down|alpha_steps_up|alpha_steps_down|pull_shift|pull_up|pull_down)$/
gold-nomatch /^u_unit\.(u_taps\.)?(pull_size|pull_shift|pull_up|pull_down)$/

[strategy sby]
use sby
engine abc pdr
