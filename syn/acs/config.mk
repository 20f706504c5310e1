# =============================================================================
# config.mk : ORFS settings for the ACS step timing
# =============================================================================
# ACS_TOP selects dm_mlse_acs_one (one step) or dm_mlse_acs_two (two steps),
# ACS_STATES the trellis, 4 or 8
ACS_TOP    ?= dm_mlse_acs_one
ACS_STATES ?= 4
ACS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
ACS_RTL := $(abspath $(ACS_DIR)/../../rtl)

export PLATFORM            = asap7
export DESIGN_NAME         = $(ACS_TOP)
export DESIGN_NICKNAME     = $(ACS_TOP)$(if $(filter-out 4,$(ACS_STATES)),_states$(ACS_STATES))
export VERILOG_TOP_PARAMS  = STATES $(ACS_STATES)
export VERILOG_FILES       = $(ACS_RTL)/pkg/dm_pkg.sv \
                             $(ACS_RTL)/mlse/dm_mlse_acs.sv \
                             $(abspath $(ACS_DIR)/$(ACS_TOP).sv)
export SDC_FILE            = $(abspath $(ACS_DIR)/constraint.sdc)
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export CORNER              = WC
export ADDER_MAP_FILE      =

# Placement, only to add wire load to the step timing
export CORE_UTILIZATION    = 30
export PLACE_DENSITY       = 0.50
