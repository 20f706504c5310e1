# =============================================================================
# m035.eqy : level estimator position step written as 2'b1
# =============================================================================
# The new constant has the value of the old one, so every matched register
# and output is proved equal by induction on the flattened wrapper.

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/if/dm_decision_if.sv rtl/if/dm_level_host_if.sv rtl/if/dm_level_if.sv rtl/level/dm_level_est.sv syn/dm_level_est_wrap.sv --top dm_level_est_wrap
prep -top dm_level_est_wrap
flatten
opt_clean -purge

[gate]
read_slang rtl/pkg/dm_pkg.sv rtl/if/dm_decision_if.sv rtl/if/dm_level_host_if.sv rtl/if/dm_level_if.sv build/mutants/m035/rtl/level/dm_level_est.sv syn/dm_level_est_wrap.sv --top dm_level_est_wrap
prep -top dm_level_est_wrap
flatten
opt_clean -purge

[strategy sat]
use sat
depth 2
