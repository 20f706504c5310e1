# =============================================================================
# config.mk : OpenROAD flow settings for the lane on ASAP7
# =============================================================================

# The top Makefile passes SYN_TOP, SYN_WIDTH and SYN_SRCS in the environment,
# SYN_BLACKBOXES and SYN_TAG for a run that leaves modules out, and
# SYN_STATES for an eight-state run.
SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

# ---- Design ------------------------------------------------------------------

export PLATFORM           = asap7
export DESIGN_NAME        = $(SYN_TOP)
export DESIGN_NICKNAME    = $(SYN_TOP)_w$(SYN_WIDTH)$(if $(SYN_TAG),_$(SYN_TAG))
export VERILOG_FILES      = $(SYN_SRCS)
export VERILOG_DEFINES    = -D DM_ASAP7_MACROS
export SDC_FILE           = $(abspath $(SYN_DIR)/constraint.sdc)
export SYNTH_BLACKBOXES   = $(SYN_BLACKBOXES)

# The wrappers take the width as LANES and the two lane tops as LANE_WIDTH. A
# top without that parameter, such as the one-position FFE wrapper, ignores it.
# The MLSE state count goes to a wrapper as STATES in the same way, and to
# the receive lane as MLSE_STATES, only when SYN_STATES is set.
ifeq ($(SYN_TOP),dm_lane)
export VERILOG_TOP_PARAMS = LANE_WIDTH $(SYN_WIDTH)$(if $(SYN_STATES), MLSE_STATES $(SYN_STATES))
else ifeq ($(SYN_TOP),dm_tx_lane)
export VERILOG_TOP_PARAMS = LANE_WIDTH $(SYN_WIDTH)
else
export VERILOG_TOP_PARAMS = LANES $(SYN_WIDTH)$(if $(SYN_STATES), STATES $(SYN_STATES))
endif

# ---- Synthesis ---------------------------------------------------------------

# Every module above the platform's minimum keep size (1,000 NAND2 gates on
# ASAP7) keeps its own hierarchy, and slang's instance caching gives instances
# with equal parameters one shared module. A per-position slice is then mapped
# once however many times the lane instantiates it.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS   = --disable-instance-caching=false
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE     :=
export CORNER             = WC
export CORNERS            = WC BC

# Design edits ahead of synthesis
export SYNTH_CANONICALIZE_TCL = $(abspath $(SYN_DIR)/canonicalize.tcl)

# The MLSE output delay is a flop array that synthesis reads as a memory of
# about 8,800 bits at full width and maps to flops, as the RTL intends. The
# limit is raised above that, so the check still stops a larger array.
export SYNTH_MEMORY_MAX_BITS  = 16384

# ---- RAM macros --------------------------------------------------------------

# DM_ASAP7_MACROS makes the RAM wrapper tile arrays over 4,096 bits into PDK
# macros. Only the macros named in rtl/common are listed.
MACROS                    = $(sort $(shell grep -ohE 'fake(ram|regfile)[0-9a-z_]+x[0-9]+' $(RTL_DIR)/common/*.sv 2>/dev/null))
export ADDITIONAL_LEFS    = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*

# ---- Clock tree --------------------------------------------------------------

# The port delays refer to a register clock pin chosen once the tree is
# built, so syn/cts_ports.tcl sets them after CTS and runs the timing repair
# of the CTS step itself. The stock repair would otherwise fix hold against
# delays taken at the clock port, one insertion delay early.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(abspath $(SYN_DIR)/cts_ports.tcl)

# Hold is repaired for 10 ps of slack rather than 0. The routed parasitics
# move a repaired path by a few ps after the last repair, which left a port
# path of the decoder at -1.8 ps.
export HOLD_SLACK_MARGIN      = 10

# ---- Floorplan ---------------------------------------------------------------

export CORE_UTILIZATION   = 40

# The FFE shared logic with its positions stubbed has 2,281 ports at width
# 32, more than the edge of a 40 % core holds at two tracks per pin.
ifeq ($(SYN_TOP)_$(SYN_TAG),dm_ffe_wrap_shared)
export CORE_UTILIZATION   = 35
endif

# The register file carries every configuration field of the lane to its
# ports, 5,348 pins at width 32, which need a 514 um die edge.
ifeq ($(SYN_TOP),dm_regs_wrap)
export CORE_UTILIZATION   = 15
endif
export PLACE_DENSITY      = 0.55

# The DAC output register drives all 256 outputs at width 32 straight from a
# flop, and the hold repair needs two or more buffers per output, more than 40 %
# of its instances.
ifeq ($(SYN_TOP),dm_tx_out_wrap)
export HOLD_BUFFER_PERCENT = 100
endif

