# =============================================================================
# canonicalize.tcl : design edits ahead of hierarchical synthesis
# =============================================================================

# ---- FFE slice ---------------------------------------------------------------

# Flatten the compressor levels into the slice, so that the columns a level
# never carries fold to constants. The slice stays one kept module that every
# position shares. Designs without a slice are left alone to avoid an empty
# selection warning.
set modules [tee -q -s result.string select -list-mod *]
if {[lsearch -glob $modules {dm_ffe_slice$*}] >= 0} {
  flatten {dm_ffe_slice$*}
}

# ---- Lane units --------------------------------------------------------------

# A lane run keeps every unit instance of dm_lane, however small, so that the
# unit ports stay in the netlist as hierarchical pins for the boundary timing.
# The FFE slice is kept by name because the size estimate of the flow falls
# under its keep limit, and flattened it would be mapped once per position.
if {$::env(DESIGN_NAME) == "dm_lane"} {
  setattr -mod -set keep_hierarchy 1 dm_lane/c:u_* %M dm_lane/c:u_* %d
  setattr -mod -set keep_hierarchy 1 {dm_ffe_slice$*}
}
