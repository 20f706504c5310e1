# =============================================================================
# m014.eqy : slicer saturation bound, mutant against the original
# =============================================================================

[gold]
read_slang rtl/pkg/dm_pkg.sv rtl/slicer/dm_slicer_core.sv --top dm_slicer_core -G LANES=2
prep -top dm_slicer_core

[gate]
read_slang rtl/pkg/dm_pkg.sv build/mutants/m014/rtl/slicer/dm_slicer_core.sv --top dm_slicer_core -G LANES=2
prep -top dm_slicer_core

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
