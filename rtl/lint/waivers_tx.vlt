// =============================================================================
// waivers_tx.vlt : Verilator lint waivers of the transmit lane
// =============================================================================

`verilator_config

// ---- Shared package ----------------------------------------------------------

// The transmit lane takes only its APB widths, the lane width and the symbol
// and PRBS sizes from the receive lane's package, and leaves the rest unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/dm_pkg.sv"
