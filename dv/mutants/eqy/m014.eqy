# =============================================================================
# m014.eqy : slicer saturation bound, mutant against the original
# =============================================================================
# The mutant changes one comparison and no register, so every register is
# matched by name and each partition between them is proved by induction.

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
