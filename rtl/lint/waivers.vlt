// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// ---- Shared package ----------------------------------------------------------

// The package holds the widths of every unit, and a build that leaves a unit
// out (the MLSE and level estimator before they land) leaves its constants
// unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/dm_pkg.sv"
