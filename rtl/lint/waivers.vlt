// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// ---- Shared package ----------------------------------------------------------

// LANE_LATENCY sums the unit latencies for the testbenches, which wait on it.
// No unit of the lane reads it.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/dm_pkg.sv" -match "*'LANE_LATENCY'*"

// ---- Lane top ----------------------------------------------------------------

// The build parameter keeps the name the datasheet gives it, and its default
// is the package's four-state count that it hides.
lint_off -rule VARHIDDEN -file "*rtl/top/dm_lane.sv" -match "*'MLSE_STATES'*"
