// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// ---- Shared package ----------------------------------------------------------

// LANE_LATENCY sums the unit latencies for the testbenches, which wait on it.
// No unit of the lane reads it.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/dm_pkg.sv" -match "*'LANE_LATENCY'*"
