# =============================================================================
# m105.eqy : gear step limit compared with >= in place of >
# =============================================================================
# The two compares differ only when the raised step equals STEP_MAX, and then
# both arms of the mux give STEP_MAX, so every matched register and output of
# the eight-state estimator is proved equal on the flattened harness.

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/if/dm_decision_if.sv rtl/if/dm_level_host_if.sv rtl/if/dm_level_if.sv rtl/level/dm_level_est.sv dv/mutants/eqy/eq_level_est8_top.sv --top eq_level_est8_top
prep -top eq_level_est8_top
flatten
opt_clean -purge

[gate]
read_slang rtl/pkg/dm_pkg.sv rtl/if/dm_decision_if.sv rtl/if/dm_level_host_if.sv rtl/if/dm_level_if.sv build/mutants/m105/rtl/level/dm_level_est.sv dv/mutants/eqy/eq_level_est8_top.sv --top eq_level_est8_top
prep -top eq_level_est8_top
flatten
opt_clean -purge

[strategy sat]
use sat
depth 2
