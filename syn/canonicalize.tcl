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
