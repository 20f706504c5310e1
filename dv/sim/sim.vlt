// =============================================================================
// sim.vlt : Verilator settings of the simulation builds
// =============================================================================

`verilator_config

// ---- MLSE chain --------------------------------------------------------------

// Every stage, ACS step and branch metric stays a module of its own. The ACS
// ports are kept as variables, because otherwise Verilator writes the
// parent's signals into the step's code and the code grows with every
// instance.
no_inline -module "dm_mlse_block"
no_inline -module "dm_mlse_stage"
no_inline -module "dm_mlse_acs"
no_inline -module "dm_mlse_bm"

public_flat_rd -module "dm_mlse_acs" -var "pm_in"
public_flat_rd -module "dm_mlse_acs" -var "bm"
public_flat_rd -module "dm_mlse_acs" -var "margin"
public_flat_rd -module "dm_mlse_acs" -var "pm_out"
public_flat_rd -module "dm_mlse_acs" -var "decision"
public_flat_rd -module "dm_mlse_acs" -var "low_margin"
