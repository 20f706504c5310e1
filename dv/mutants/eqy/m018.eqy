# =============================================================================
# m018.eqy : reset value of the decoder PRBS enable stage
# =============================================================================
# Both designs start from their reset state. Every register is matched except
# prbs_en_2 and the checker's enable_1 to enable_3, which may differ while the
# valid bit of the same stage is low. The valid registers are bound, so the
# partition that reads an enable also holds the valid chain back to the
# decoder's valid_1, and abc pdr proves that no enable is read without a valid
# vector. The harness runs at 16 lanes (32 PRBS bits, the smallest checker).

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/if/dm_decision_if.sv rtl/if/dm_csr_if.sv rtl/if/dm_beat_if.sv rtl/decoder/dm_adder_tree.sv rtl/decoder/dm_prbs31_check.sv rtl/decoder/dm_decoder.sv dv/mutants/eqy/eq_decoder_top.sv --top eq_decoder_top
prep -top eq_decoder_top
flatten
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang rtl/pkg/dm_pkg.sv rtl/if/dm_decision_if.sv rtl/if/dm_csr_if.sv rtl/if/dm_beat_if.sv rtl/decoder/dm_adder_tree.sv rtl/decoder/dm_prbs31_check.sv build/mutants/m018/rtl/decoder/dm_decoder.sv dv/mutants/eqy/eq_decoder_top.sv --top eq_decoder_top
prep -top eq_decoder_top
flatten
opt_clean -purge
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[match *]
nodefault
gold-match /^(clk|rst_n|late_valid|late_mlse|late_y|late_sym|late_rel|decoder_cfg|prbs_clear)$/
gold-match /^(prbs_locked|prbs_errors|prbs_beats|beat_valid|beat_mlse|beat_data|beat_rel)$/
gold-match /^u_decoder\.(cfg_pipe|carry_sym|carry_rel|valid_1|mlse_1|level_1|flag_1|prbs_en_1|burst_1|burst_2)$/
gold-match /^u_decoder\.u_prbs\.(history|valid_1|burst_1|data_1|dirty_1|reference)$/
gold-match /^u_decoder\.u_prbs\.(valid_2|burst_2|clean_2|wrong_2|valid_3|clean_3|burst_3|count_3)$/
gold-match /^u_decoder\.u_prbs\.(lock_state|run_state|checked_4|count_4)$/

# One partition per word, not per bit
[collect *]
bind /^(beat_valid|u_decoder\.u_prbs\.valid_[123])$/
join *

[strategy sby]
use sby
engine abc pdr
