# =============================================================================
# Makefile : lint, simulation, synthesis and layout of the lane
# =============================================================================

SHELL         := /bin/bash
.SHELLFLAGS   := -o pipefail -ec
.DEFAULT_GOAL := ci

# ---- Inputs ------------------------------------------------------------------

BUILD        ?= build
RTL_F        := rtl/dm_lane.f
SVA_F        := rtl/dm_lane_sva.f
TX_RTL_F     := rtl/dm_tx_lane.f
TX_SVA_F     := rtl/dm_tx_lane_sva.f
TB_F         := dv/tb/tb_lane.f
TESTS_LIST   := dv/tests/tests.list
W32_LIST     := dv/tests/tests_w32.list
S8_LIST      := dv/tests/tests_s8.list
S8_W32_LIST  := dv/tests/tests_s8_w32.list
W32M_LIST    := dv/tests/tests_w32m.list
KNOWN_LIST   := dv/tests/known_issues.list
VLT_WAIVERS  := rtl/lint/waivers.vlt
TX_WAIVERS   := rtl/lint/waivers_tx.vlt
SLANG_FLAGS  := rtl/lint/slang.f
WIDTHS       := 224 32
SEED         ?= 1
TEST_TIMEOUT ?= 900
W32_TIMEOUT  ?= 1800
UNIT_TIMEOUT ?= 900
BUILD_JOBS   ?= $(shell nproc)
export TMPDIR := /tmp

# ---- File lists --------------------------------------------------------------

# A list may name its files from its own folder or from the repository root.
# The first source file decides which, so the tools get -F or -f.
f_items = $(shell sed -e 's://.*$$::' -e 's:\#.*$$::' $(1) 2>/dev/null | tr -s ' \t' '\n' | grep -E '\.(sv|v|svh|vh)$$')
f_root  = $(if $(wildcard $(dir $(1))$(firstword $(call f_items,$(1)))),$(dir $(1)))
f_opt   = $(if $(call f_root,$(1)),-F,-f) $(1)
f_srcs  = $(abspath $(addprefix $(call f_root,$(1)),$(call f_items,$(1))))
f_all   = $(abspath $(addprefix $(call f_root,$(1)),$(shell sed -e 's://.*$$::' -e 's:\#.*$$::' $(1) \
            2>/dev/null | tr -s ' \t' '\n' | grep -E '\.(sv|v|svh|vh|c|cc|cpp|h)$$')))

RTL_SRCS   = $(call f_srcs,$(RTL_F))
TX_SRCS    = $(call f_srcs,$(TX_RTL_F))
SVA_SRCS   = $(call f_srcs,$(SVA_F))
TB_SRCS    = $(call f_srcs,$(TB_F))
UNITS     := $(patsubst dv/unit/%/files.f,%,$(wildcard dv/unit/*/files.f))
MODEL_TESTS := $(patsubst dv/model/test_%.c,%,$(wildcard dv/model/test_*.c))
TESTS     := $(shell awk '!/^[ \t]*(\#|$$)/ { print $$1 }' $(TESTS_LIST) 2>/dev/null)
W32_TESTS := $(addprefix w32/,$(shell awk '!/^[ \t]*(\#|$$)/ { print $$1 }' $(W32_LIST) 2>/dev/null))
S8_TESTS  := $(addprefix s8/,$(shell awk '!/^[ \t]*(\#|$$)/ { print $$1 }' $(S8_LIST) 2>/dev/null))
S8_W32_TESTS := $(addprefix s8w32/,$(shell awk '!/^[ \t]*(\#|$$)/ { print $$1 }' $(S8_W32_LIST) 2>/dev/null))
W32M_TESTS   := $(addprefix w32m/,$(shell awk '!/^[ \t]*(\#|$$)/ { print $$1 }' $(W32M_LIST) 2>/dev/null))

# ---- Tools -------------------------------------------------------------------

# Verilator only writes the C++, and the testbench's own makefile compiles
# it afterwards. Verilator's memory (about 4 GB at full width) is then free
# before the compilers start, and their make joins the job slots of the
# calling make -j, or takes BUILD_JOBS when it runs alone. -O1 builds the
# full-width lane in about 40% less time than -O2 and runs the tests less than
# twice as slowly, which is the better trade for CI.
VERILATOR_ROOT := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
SIM_VLT        := dv/sim/sim.vlt
VL_GROUPS      ?= 8
VL_SIM_FLAGS   := --cc --exe --main --timing --assert -Wno-fatal -fno-dfg \
                  --x-assign unique --x-initial unique $(SIM_VLT) --output-groups $(VL_GROUPS) \
                  -CFLAGS -O1 -CFLAGS -I$(CURDIR)/sw -CFLAGS -I$(CURDIR)/dv/model -LDFLAGS -lm
vl_jobs         = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(BUILD_JOBS))

# Arguments: top module, binary, options and sources, name in messages
define vl_build
@mkdir -p $(dir $(2))
@rm -f $(2)
@echo "build $(4)"
+@{ verilator $(VL_SIM_FLAGS) --top-module $(1) -Mdir $(dir $(2))obj -o $(abspath $(2)) $(3) \
    && $(MAKE) --no-print-directory -C $(dir $(2))obj -f V$(1).mk $(vl_jobs); } > $(dir $(2))build.log 2>&1 \
  || { tail -n 40 $(dir $(2))build.log; echo "build $(4): FAILED, log $(dir $(2))build.log"; exit 1; }
endef
RUN_FLAGS      := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# The unit testbenches and the width-32 lane testbench count line, branch and
# cover points, and every run leaves its counts next to its result. The
# mutant runs build without them (COVERAGE=no). The lane registers about
# 21,000 points in one function, which takes gcc over half an hour at -O1, so
# functions are split every 500 statements.
COVERAGE       ?= yes
VL_COV_FLAGS   := $(if $(filter yes,$(COVERAGE)),--coverage-line --coverage-user --output-split-cfuncs 500)
COV_RUN_FLAGS   = +verilator+coverage+file+$(abspath $(@:.res=.dat))

# LANES builds the lane testbench and the width-parameterized unit
# testbenches at a reduced width, as the mutant runs do.
LANES          ?=
LANE_WIDTH_OPT  = $(if $(LANES),+define+TB_LANES=$(LANES))
unit_width_opt  = $(if $(LANES),$(if $(shell grep -l 'parameter int LANES' dv/unit/$(1)/tb_$(1).sv),-GLANES=$(LANES)))
MAIN_RE        := ^[[:space:]]*int[[:space:]]+main[[:space:]]*[(]
MODEL_SRCS     := $(shell grep -L -E '$(MAIN_RE)' dv/model/*.c 2>/dev/null)
MODEL_OBJS     := $(patsubst dv/model/%.c,$(BUILD)/model/%.o,$(MODEL_SRCS))
MODEL_CFLAGS   := -O2 -std=gnu11 -Wall -fPIC -Idv/model -Isw \
                  -I$(VERILATOR_ROOT)/include/vltstd

.PHONY: octal ci lint lint-tx formal sims test coverage test-runs elab elab-tx boundary boundary-timing synth synth-acs synth-mlse synth-mlse-shared synth-bm synth-level synth-ffe pnr pnr-gate netlist-test netlist-test-tx xcheck xcheck-lane xcheck-tx_lane snr-points snr-points-8 presets mlse-scale acq-model alpha-model jitter-model mutants model clean FORCE
.SECONDEXPANSION:

ci:
	@rc=0; \
	$(MAKE) --no-print-directory lint || rc=1; \
	$(MAKE) --no-print-directory elab || rc=1; \
	$(MAKE) --no-print-directory formal || rc=1; \
	$(MAKE) --no-print-directory -j1 mutants || rc=1; \
	$(MAKE) --no-print-directory test || rc=1; \
	$(MAKE) --no-print-directory coverage || rc=1; \
	exit $$rc

clean:
	rm -rf $(BUILD)

# ---- Lint --------------------------------------------------------------------

# The eight-state build is linted beside the default one at both widths,
# with the same waivers, so a waiver that only one build needs says so.
lint: $(foreach w,$(WIDTHS),lint-verilator-$(w) lint-slang-$(w)) \
      $(foreach w,$(WIDTHS),lint-verilator-states8-$(w) lint-slang-states8-$(w)) lint-tx

lint-tx: $(foreach w,$(WIDTHS),lint-tx-verilator-$(w) lint-tx-slang-$(w))

# Arguments: width, further options, log name, name in messages
define lint_verilator
@mkdir -p $(BUILD)/lint
@if verilator --lint-only -Wall --top-module dm_lane -GLANE_WIDTH=$(1) $(2) \
    $(VLT_WAIVERS) $(call f_opt,$(RTL_F)) $(call f_opt,$(SVA_F)) \
    > $(BUILD)/lint/verilator_$(3).log 2>&1; then \
  echo "lint verilator $(4): clean"; \
else \
  cat $(BUILD)/lint/verilator_$(3).log; \
  echo "lint verilator $(4): FAILED"; exit 1; \
fi
endef

define lint_slang
@mkdir -p $(BUILD)/lint
@if slang --top dm_lane -G LANE_WIDTH=$(1) $(2) -Wextra -Werror \
    -f $(SLANG_FLAGS) $(call f_opt,$(RTL_F)) $(call f_opt,$(SVA_F)) \
    > $(BUILD)/lint/slang_$(3).log 2>&1; then \
  echo "lint slang $(4): clean"; \
else \
  cat $(BUILD)/lint/slang_$(3).log; \
  echo "lint slang $(4): FAILED"; exit 1; \
fi
endef

# Make takes the rule with the shorter stem, so lint-verilator-states8-32
# reaches the eight-state rule.
lint-verilator-%: FORCE
	$(call lint_verilator,$*,,$*,LANE_WIDTH=$*)

lint-slang-%: FORCE
	$(call lint_slang,$*,,$*,LANE_WIDTH=$*)

lint-verilator-states8-%: FORCE
	$(call lint_verilator,$*,-GMLSE_STATES=8,states8_$*,LANE_WIDTH=$* MLSE_STATES=8)

lint-slang-states8-%: FORCE
	$(call lint_slang,$*,-G MLSE_STATES=8,states8_$*,LANE_WIDTH=$* MLSE_STATES=8)

# The transmit lane is linted as its own top from its own lists, so the
# receive lane's lists and waivers stay as they are.
lint-tx-verilator-%: FORCE
	@mkdir -p $(BUILD)/lint
	@if verilator --lint-only -Wall --top-module dm_tx_lane -GLANE_WIDTH=$* \
	    $(TX_WAIVERS) $(call f_opt,$(TX_RTL_F)) $(call f_opt,$(TX_SVA_F)) \
	    > $(BUILD)/lint/tx_verilator_$*.log 2>&1; then \
	  echo "lint verilator dm_tx_lane LANE_WIDTH=$*: clean"; \
	else \
	  cat $(BUILD)/lint/tx_verilator_$*.log; \
	  echo "lint verilator dm_tx_lane LANE_WIDTH=$*: FAILED"; exit 1; \
	fi

lint-tx-slang-%: FORCE
	@mkdir -p $(BUILD)/lint
	@if slang --top dm_tx_lane -G LANE_WIDTH=$* -Wextra -Werror \
	    -f $(SLANG_FLAGS) $(call f_opt,$(TX_RTL_F)) $(call f_opt,$(TX_SVA_F)) \
	    > $(BUILD)/lint/tx_slang_$*.log 2>&1; then \
	  echo "lint slang dm_tx_lane LANE_WIDTH=$*: clean"; \
	else \
	  cat $(BUILD)/lint/tx_slang_$*.log; \
	  echo "lint slang dm_tx_lane LANE_WIDTH=$*: FAILED"; exit 1; \
	fi

# ---- Simulation builds -------------------------------------------------------

$(BUILD)/model/%.o: dv/model/%.c
	@mkdir -p $(@D)
	gcc $(MODEL_CFLAGS) -MMD -c -o $@ $<

-include $(MODEL_OBJS:.o=.d)

model: $(MODEL_OBJS)

# Missing sources are left to the compiler, which names them in the build log.
# A unit testbench that imports DPI functions and names no C file in its list
# is linked with the whole C model. A build first removes its old binary, so a
# failed build never runs a stale one.
unit_model = $(if $(filter %.c,$(call f_all,$(1))),,$(if $(shell grep -l DPI-C $(call f_srcs,$(1))),$(MODEL_OBJS)))

$(BUILD)/unit/%/sim: dv/unit/%/files.f $$(wildcard $$(call f_all,dv/unit/$$*/files.f)) \
                     $$(call unit_model,dv/unit/$$*/files.f) $(SIM_VLT)
	$(call vl_build,tb_$*,$@,$(VL_COV_FLAGS) $(call unit_width_opt,$*) $(call f_opt,$<) $(abspath $(filter %.o,$^)),unit/$*)

# ---- MLSE block library ------------------------------------------------------

# Verilator writes the code of an MLSE block once per instance, and the seven
# blocks of the full-width lane came to 605 of its 638 MB of C++. The
# full-width lane and the eight-lane testbench therefore link the block as a
# library, built once from the RTL list behind the wrapper module that
# Verilator writes for it. Their source list is the RTL list with the block's
# own file swapped for that wrapper. The library is rebuilt when the package
# or an MLSE file changes.
MLSE_LIB_SRCS := rtl/pkg/dm_pkg.sv $(wildcard rtl/mlse/*.sv)
MLSE_LIB_DIR  := $(BUILD)/mlse_lib
MLSE_LIB      := $(MLSE_LIB_DIR)/libdm_mlse_block.a
MLSE_LIB_F    := $(MLSE_LIB_DIR)/dm_lane.f
MLSE_LIB_OPTS  = +define+DM_MLSE_LIB -f $(MLSE_LIB_F) $(abspath $(MLSE_LIB))
VL_LIB_FLAGS  := --cc --assert -Wno-fatal -fno-dfg --x-assign unique --x-initial unique $(SIM_VLT) \
                 --output-groups $(VL_GROUPS) -CFLAGS -O1

# Arguments: trellis states, name in messages
define mlse_lib_build
@mkdir -p $(@D)
@rm -f $@
@echo "build $(2)"
+@{ verilator $(VL_LIB_FLAGS) -GSTATES=$(1) --lib-create dm_mlse_block --top-module dm_mlse_block \
    -Mdir $(@D) $(call f_opt,$(RTL_F)) && $(MAKE) --no-print-directory -C $(@D) -f Vdm_mlse_block.mk \
    $(vl_jobs); } > $(@D)/build.log 2>&1 \
  || { tail -n 40 $(@D)/build.log; echo "build $(2): FAILED, log $(@D)/build.log"; exit 1; }
endef

# The wrapper that Verilator writes has no parameters, while dm_mlse sets
# STATES on the block, so the lanes read a copy of it that takes STATES and
# stops the simulation when it differs from the count the library was built
# for. Argument: trellis states.
define mlse_lib_wrapper
@sed -e 's/^module dm_mlse_block (/module dm_mlse_block #(parameter int STATES = $(1)) (/' \
     -e 's/^endmodule/    initial if (STATES != $(1)) $$fatal(1, "dm_mlse_block library built for $(1) states");\nendmodule/' \
     $(@D)/dm_mlse_block.sv > $@
@grep -q 'parameter int STATES' $@ || { rm -f $@; echo "no STATES in $@"; exit 1; }
endef

$(MLSE_LIB): $(RTL_F) $(SIM_VLT) $(MLSE_LIB_SRCS)
	$(call mlse_lib_build,4,MLSE block library)

$(MLSE_LIB_DIR)/dm_mlse_block_lib.sv: $(MLSE_LIB)
	$(call mlse_lib_wrapper,4)

$(MLSE_LIB_F): $(RTL_F) $(MLSE_LIB_DIR)/dm_mlse_block_lib.sv
	@mkdir -p $(@D)
	@printf '%s\n' $(filter-out %/dm_mlse_block.sv,$(RTL_SRCS)) $(abspath $(MLSE_LIB_DIR))/dm_mlse_block_lib.sv > $@

# The eight-state lane links a block library built with STATES at 8, in a
# folder of its own.
MLSE8_LIB_DIR := $(BUILD)/mlse_lib8
MLSE8_LIB     := $(MLSE8_LIB_DIR)/libdm_mlse_block.a
MLSE8_LIB_F   := $(MLSE8_LIB_DIR)/dm_lane.f
MLSE8_LIB_OPTS = +define+DM_MLSE_LIB -f $(MLSE8_LIB_F) $(abspath $(MLSE8_LIB))

$(MLSE8_LIB): $(RTL_F) $(SIM_VLT) $(MLSE_LIB_SRCS)
	$(call mlse_lib_build,8,eight-state MLSE block library)

$(MLSE8_LIB_DIR)/dm_mlse_block_lib.sv: $(MLSE8_LIB)
	$(call mlse_lib_wrapper,8)

$(MLSE8_LIB_F): $(RTL_F) $(MLSE8_LIB_DIR)/dm_mlse_block_lib.sv
	@mkdir -p $(@D)
	@printf '%s\n' $(filter-out %/dm_mlse_block.sv,$(RTL_SRCS)) $(abspath $(MLSE8_LIB_DIR))/dm_mlse_block_lib.sv > $@

# ---- Lane testbenches --------------------------------------------------------

$(BUILD)/lane/sim: $(SVA_F) $(TB_F) $(MODEL_OBJS) $(SIM_VLT) $(MLSE_LIB_F) $(MLSE_LIB) \
                   $$(wildcard $$(RTL_SRCS) $$(SVA_SRCS) $$(TB_SRCS))
	$(call vl_build,tb_lane,$@,$(LANE_WIDTH_OPT) $(MLSE_LIB_OPTS) $(call f_opt,$(SVA_F)) \
	  $(call f_opt,$(TB_F)) $(abspath $(MODEL_OBJS)),tb_lane)

# The long calibration runs use a second lane testbench at width 32.
$(BUILD)/lane32/sim: $(RTL_F) $(SVA_F) $(TB_F) $(MODEL_OBJS) $(SIM_VLT) \
                     $$(wildcard $$(RTL_SRCS) $$(SVA_SRCS) $$(TB_SRCS))
	$(call vl_build,tb_lane,$@,$(VL_COV_FLAGS) +define+TB_LANES=32 $(call f_opt,$(RTL_F)) $(call f_opt,$(SVA_F)) \
	  $(call f_opt,$(TB_F)) $(abspath $(MODEL_OBJS)),tb_lane at width 32)

# The same lane built with DM_ASAP7_MACROS, as synthesis builds it, so the
# RAM wrapper tiles every array over 4,096 bits onto the register file macro.
# The macro is the model of dv/netlist, which gives no defined word for a read
# of the address written in the same cycle. Its runs count no coverage.
MACRO_MODEL := dv/netlist/fakeregfile_64x64.sv

$(BUILD)/lane32m/sim: $(RTL_F) $(SVA_F) $(TB_F) $(MODEL_OBJS) $(SIM_VLT) $(MACRO_MODEL) \
                      $$(wildcard $$(RTL_SRCS) $$(SVA_SRCS) $$(TB_SRCS))
	$(call vl_build,tb_lane,$@,+define+TB_LANES=32 +define+DM_ASAP7_MACROS $(abspath $(MACRO_MODEL)) \
	  $(call f_opt,$(RTL_F)) $(call f_opt,$(SVA_F)) $(call f_opt,$(TB_F)) \
	  $(abspath $(MODEL_OBJS)),tb_lane at width 32 with the RAM macros)

# The eight-state build (MLSE_STATES 8) at full width and at width 32. The
# testbench passes TB_MLSE_STATES to the lane and to the model.
S8_OPT := +define+TB_MLSE_STATES=8

$(BUILD)/lane8/sim: $(SVA_F) $(TB_F) $(MODEL_OBJS) $(SIM_VLT) $(MLSE8_LIB_F) $(MLSE8_LIB) \
                    $$(wildcard $$(RTL_SRCS) $$(SVA_SRCS) $$(TB_SRCS))
	$(call vl_build,tb_lane,$@,$(S8_OPT) $(LANE_WIDTH_OPT) $(MLSE8_LIB_OPTS) $(call f_opt,$(SVA_F)) \
	  $(call f_opt,$(TB_F)) $(abspath $(MODEL_OBJS)),tb_lane with eight states)

$(BUILD)/lane8_32/sim: $(RTL_F) $(SVA_F) $(TB_F) $(MODEL_OBJS) $(SIM_VLT) \
                       $$(wildcard $$(RTL_SRCS) $$(SVA_SRCS) $$(TB_SRCS))
	$(call vl_build,tb_lane,$@,$(VL_COV_FLAGS) $(S8_OPT) +define+TB_LANES=32 $(call f_opt,$(RTL_F)) \
	  $(call f_opt,$(SVA_F)) $(call f_opt,$(TB_F)) $(abspath $(MODEL_OBJS)),tb_lane with eight states at width 32)

# ---- Eight lanes -------------------------------------------------------------

# Eight lanes at width 32 on one clock. The test runs the testbench twice
# with the same seeds, side by side: once with the disturbances left out and
# once with them. A third call compares the port digests of every lane of the
# two runs up to that lane's own disturbance.
OCTAL_F       := dv/octal/tb_octal.f
OCTAL_SIM     := $(BUILD)/octal/sim
OCTAL_FLAGS   := +SEED=7
OCTAL_TIMEOUT ?= 3600
OCTAL_DIR     := $(BUILD)/test/octal

$(OCTAL_SIM): $(SVA_F) $(OCTAL_F) $(BUILD)/model/dm_chan.o $(SIM_VLT) $(MLSE_LIB_F) $(MLSE_LIB) \
              $$(wildcard $$(RTL_SRCS) $$(SVA_SRCS) $$(call f_all,$(OCTAL_F)) dv/octal/*.svh)
	$(call vl_build,tb_octal,$@,$(MLSE_LIB_OPTS) $(call f_opt,$(SVA_F)) $(call f_opt,$(OCTAL_F)) \
	  $(abspath $(BUILD)/model/dm_chan.o),tb_octal)

octal: $(OCTAL_SIM)
	@rm -rf $(OCTAL_DIR)
	@$(MAKE) --no-print-directory -j2 $(OCTAL_DIR)/eight_lanes.res
	@result=$$(cat $(OCTAL_DIR)/eight_lanes.res); echo "$$result  octal/eight_lanes"; \
	[ "$$result" = PASS ]

$(OCTAL_DIR)/quiet.res: FORCE $(OCTAL_SIM)
	@$(call run_sim,$(OCTAL_SIM),$(OCTAL_FLAGS) +DISTURB=0 +DIGEST=$(@:.res=.digest),$(OCTAL_TIMEOUT))

$(OCTAL_DIR)/disturbed.res: FORCE $(OCTAL_SIM)
	@$(call run_sim,$(OCTAL_SIM),$(OCTAL_FLAGS) +DISTURB=1 +DIGEST=$(@:.res=.digest),$(OCTAL_TIMEOUT))

$(OCTAL_DIR)/eight_lanes.res: $(OCTAL_DIR)/quiet.res $(OCTAL_DIR)/disturbed.res
	@quiet=$$(cat $(OCTAL_DIR)/quiet.res); disturbed=$$(cat $(OCTAL_DIR)/disturbed.res); \
	if [ "$$quiet" != PASS ]; then echo "FAIL undisturbed run: $${quiet#FAIL }" > $@; exit 0; fi; \
	if [ "$$disturbed" != PASS ]; then echo "FAIL disturbed run: $${disturbed#FAIL }" > $@; exit 0; fi; \
	$(call run_sim,$(OCTAL_SIM),$(OCTAL_FLAGS) +DISTURB=1 +COMPARE=1 +DIGEST=$(OCTAL_DIR)/disturbed.digest \
	  +REFERENCE=$(OCTAL_DIR)/quiet.digest,60)

# ---- Test runs ---------------------------------------------------------------

# A run leaves one result line: PASS, or FAIL with the reason. A missing
# binary is a failed build, so every test still gets its line.
define run_sim
mkdir -p $(@D); \
log=$(@:.res=.log); \
if [ ! -x $(1) ]; then echo "FAIL build error" > $@; exit 0; fi; \
rc=0; timeout -k 10 $(3) $(1) $(RUN_FLAGS) $(2) > $$log 2>&1 || rc=$$?; \
if   [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then echo "FAIL time-out after $(3) s" > $@; \
elif [ $$rc -ne 0 ]; then echo "FAIL exit status $$rc" > $@; \
elif grep -q -E '^%(Error|Fatal)|TEST FAILED' $$log; then echo "FAIL error in log" > $@; \
elif ! grep -q -E '^[[:space:]]*TEST PASSED[[:space:]]*$$' $$log; then echo "FAIL no TEST PASSED line" > $@; \
else echo "PASS" > $@; fi
endef

# Every run depends on its testbench, so make -j starts it as soon as that
# build is done. A failed build leaves its runs without a result line, which
# the summary reports as a failure. The unit and model runs take static
# pattern rules, because make does not look for a missing binary through
# a second pattern rule.
MODEL_SIMS    := $(foreach m,$(MODEL_TESTS),$(BUILD)/model/test_$(m))
MODEL_RESULTS := $(foreach m,$(MODEL_TESTS),$(BUILD)/test/model/$(m).res)
UNIT_SIMS     := $(foreach u,$(UNITS),$(BUILD)/unit/$(u)/sim)
UNIT_RESULTS  := $(foreach u,$(UNITS),$(BUILD)/test/unit/$(u).res)

$(UNIT_RESULTS): $(BUILD)/test/unit/%.res: FORCE $(BUILD)/unit/%/sim
	@rm -f $(@:.res=.dat)
	@$(call run_sim,$(BUILD)/unit/$*/sim,$(COV_RUN_FLAGS),$(UNIT_TIMEOUT))

# C self-tests of the reference model
$(BUILD)/model/test_%: dv/model/test_%.c $(MODEL_OBJS)
	@rm -f $@
	gcc $(MODEL_CFLAGS) -o $@ $^ -lm

$(MODEL_RESULTS): $(BUILD)/test/model/%.res: FORCE $(BUILD)/model/test_%
	@$(call run_sim,$(BUILD)/model/test_$*,,$(UNIT_TIMEOUT))

# A lane test is looked up in both lists, so a test of the width-32 list can
# also be run alone on the lane testbench, as the mutant runs do.
test_args = $(shell awk '$$1 == "$(1)" { $$1 = ""; print; exit }' $(TESTS_LIST) $(W32_LIST))

$(BUILD)/test/%.res: FORCE $(BUILD)/lane/sim
	@$(call run_sim,$(BUILD)/lane/sim,$(call test_args,$*),$(TEST_TIMEOUT))

$(BUILD)/test/w32/%.res: FORCE $(BUILD)/lane32/sim
	@rm -f $(@:.res=.dat)
	@$(call run_sim,$(BUILD)/lane32/sim,$(call test_args,$*) $(COV_RUN_FLAGS),$(W32_TIMEOUT))

# Runs on the RAM macros take their arguments from their own list
w32m_test_args = $(shell awk '$$1 == "$(1)" { $$1 = ""; print; exit }' $(W32M_LIST))

$(BUILD)/test/w32m/%.res: FORCE $(BUILD)/lane32m/sim
	@$(call run_sim,$(BUILD)/lane32m/sim,$(call w32m_test_args,$*),$(W32_TIMEOUT))

# Eight-state runs take their arguments from the two eight-state lists
s8_test_args = $(shell awk '$$1 == "$(1)" { $$1 = ""; print; exit }' $(S8_LIST) $(S8_W32_LIST))

$(BUILD)/test/s8/%.res: FORCE $(BUILD)/lane8/sim
	@$(call run_sim,$(BUILD)/lane8/sim,$(call s8_test_args,$*),$(TEST_TIMEOUT))

$(BUILD)/test/s8w32/%.res: FORCE $(BUILD)/lane8_32/sim
	@rm -f $(@:.res=.dat)
	@$(call run_sim,$(BUILD)/lane8_32/sim,$(call s8_test_args,$*) $(COV_RUN_FLAGS),$(W32_TIMEOUT))

# An unknown test name must stop the lane testbench with an error that names
# the test, and never crash it.
$(BUILD)/test/tb/unknown_test.res: FORCE $(BUILD)/lane32/sim
	@mkdir -p $(@D); log=$(@:.res=.log); \
	rc=0; timeout -k 10 120 $(BUILD)/lane32/sim $(RUN_FLAGS) +TEST=no_such_test > $$log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ] || [ $$rc -ge 124 ]; then echo "FAIL exit status $$rc" > $@; \
	elif ! grep -q "unknown test 'no_such_test'" $$log; then echo "FAIL no message naming the test" > $@; \
	elif ! grep -q -x 'TEST FAILED' $$log; then echo "FAIL no TEST FAILED line" > $@; \
	else echo "PASS" > $@; fi

# Every testbench of make test
sims: $(OCTAL_SIM) $(BUILD)/lane/sim $(BUILD)/lane32/sim $(BUILD)/lane32m/sim $(BUILD)/lane8/sim \
      $(BUILD)/lane8_32/sim $(UNIT_SIMS) $(MODEL_SIMS)

TEST_RESULTS  := $(foreach t,$(TESTS),$(BUILD)/test/$(t).res)
W32_RESULTS   := $(foreach t,$(W32_TESTS),$(BUILD)/test/$(t).res)
S8_RESULTS    := $(foreach t,$(S8_TESTS) $(S8_W32_TESTS),$(BUILD)/test/$(t).res)
W32M_RESULTS  := $(foreach t,$(W32M_TESTS),$(BUILD)/test/$(t).res)
CHECK_NAMES   := $(addprefix model/,$(MODEL_TESTS)) $(addprefix unit/,$(UNITS)) $(TESTS) $(W32_TESTS) \
                 $(S8_TESTS) $(S8_W32_TESTS) $(W32M_TESTS) tb/unknown_test octal/eight_lanes

# Build failures are kept going (-k) and show up as failed tests.
test: FORCE
	@rm -rf $(BUILD)/test
	@$(MAKE) --no-print-directory -k test-runs || true
	@known=$$(sed -e 's/[[:space:]]*#.*//' $(KNOWN_LIST) 2>/dev/null | awk 'NF { print $$1 }'); \
	pass=0; fail=0; kfail=0; kpass=0; bad=0; \
	for name in $(CHECK_NAMES); do \
	  result=$$(cat $(BUILD)/test/$$name.res 2>/dev/null || echo "FAIL no result"); \
	  listed=0; grep -q -x -F "$$name" <<< "$$known" && listed=1; \
	  if [ "$$result" = PASS ]; then \
	    pass=$$((pass + 1)); \
	    if [ $$listed = 1 ]; then kpass=$$((kpass + 1)); \
	      printf 'PASS  %-32s listed as a known issue, now passes\n' $$name; \
	    else printf 'PASS  %s\n' $$name; fi; \
	  else \
	    fail=$$((fail + 1)); \
	    if [ $$listed = 1 ]; then kfail=$$((kfail + 1)); \
	      printf 'FAIL  %-32s %s (known issue)\n' $$name "$${result#FAIL }"; \
	    else bad=$$((bad + 1)); \
	      printf 'FAIL  %-32s %s, log %s\n' $$name "$${result#FAIL }" $(BUILD)/test/$$name.log; fi; \
	  fi; \
	done; \
	echo "known issues: $$kfail failed as listed, $$kpass listed but passed"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$bad -eq 0 ]

# Make starts the prerequisites in this order as job slots come free, each
# build before the first run that needs it. The eight-lane chain is the
# longest, then the runs measured to take longest, so that no long run is
# left to start at the end.
LONG_RUNS := $(OCTAL_DIR)/eight_lanes.res \
             $(filter $(W32_RESULTS) $(UNIT_RESULTS) $(TEST_RESULTS) $(S8_RESULTS), \
               $(BUILD)/test/w32/cal_conv_p1.res $(BUILD)/test/unit/tical.res \
               $(BUILD)/test/ber_loops_p0.res $(BUILD)/test/s8/ber_loops_p0.res \
               $(BUILD)/test/acq_long_p150.res $(BUILD)/test/s8/ber_loops_p1.res \
               $(BUILD)/test/acq_jittery_p150.res $(BUILD)/test/w32/cal_conv_p0.res \
               $(BUILD)/test/w32/cal_conv_p2.res)

test-runs: $(LONG_RUNS) $(TEST_RESULTS) $(W32_RESULTS) $(S8_RESULTS) $(W32M_RESULTS) \
           $(BUILD)/test/tb/unknown_test.res $(UNIT_RESULTS) $(MODEL_RESULTS)

# ---- Transmit lane -----------------------------------------------------------

# The transmit testbench runs the lane beside its bit-true model, at full width
# for the tests that measure a target and at width 32 for the rest. Its runs
# are checked by make test like the receive lane's.
TX_TB_F      := dv/tb_tx/tb_tx.f
TX_LIST      := dv/tests/tx_tests.list
TX_W32_LIST  := dv/tests/tx_tests_w32.list
TX_TIMEOUT   ?= 900
TX_SVA_SRCS   = $(call f_srcs,$(TX_SVA_F))
TX_TB_SRCS    = $(call f_srcs,$(TX_TB_F))
TX_TESTS     := $(addprefix tx/,$(shell awk '!/^[ \t]*(\#|$$)/ { print $$1 }' $(TX_LIST) 2>/dev/null))
TX_W32_TESTS := $(addprefix tx32/,$(shell awk '!/^[ \t]*(\#|$$)/ { print $$1 }' $(TX_W32_LIST) 2>/dev/null))
TX_SOURCES    = $(call f_opt,$(TX_RTL_F)) $(call f_opt,$(TX_SVA_F)) $(call f_opt,$(TX_TB_F)) \
                $(abspath $(MODEL_OBJS))

$(BUILD)/tx/sim: $(TX_RTL_F) $(TX_SVA_F) $(TX_TB_F) $(MODEL_OBJS) $(SIM_VLT) \
                 $$(wildcard $$(TX_SRCS) $$(TX_SVA_SRCS) $$(TX_TB_SRCS))
	$(call vl_build,tb_tx_lane,$@,$(TX_SOURCES),tb_tx_lane)

$(BUILD)/tx32/sim: $(TX_RTL_F) $(TX_SVA_F) $(TX_TB_F) $(MODEL_OBJS) $(SIM_VLT) \
                   $$(wildcard $$(TX_SRCS) $$(TX_SVA_SRCS) $$(TX_TB_SRCS))
	$(call vl_build,tb_tx_lane,$@,+define+TB_LANES=32 $(TX_SOURCES),tb_tx_lane at width 32)

tx_test_args = $(shell awk '$$1 == "$(1)" { $$1 = ""; print; exit }' $(TX_LIST) $(TX_W32_LIST))

$(BUILD)/test/tx/%.res: FORCE $(BUILD)/tx/sim
	@$(call run_sim,$(BUILD)/tx/sim,$(call tx_test_args,$*),$(TX_TIMEOUT))

$(BUILD)/test/tx32/%.res: FORCE $(BUILD)/tx32/sim
	@$(call run_sim,$(BUILD)/tx32/sim,$(call tx_test_args,$*),$(TX_TIMEOUT))

TX_RESULTS   := $(foreach t,$(TX_TESTS) $(TX_W32_TESTS),$(BUILD)/test/$(t).res)
CHECK_NAMES  += $(TX_TESTS) $(TX_W32_TESTS)

sims: $(BUILD)/tx/sim $(BUILD)/tx32/sim
test-runs: $(TX_RESULTS)

# ---- Coverage ----------------------------------------------------------------

# Merges the counts that make test left from the unit tests and the width-32
# lane tests of both lanes, and reports them by unit. It runs no simulation. A
# run without counts fails the report, unless the test is a listed known issue.
COV_DIR     := $(BUILD)/coverage
COV_UNITS   := ingress ffe slicer level mlse decoder stream regs cdr adapt seq tical monitor common top tx
COV_RUNS     = $(addprefix unit/,$(UNITS)) $(W32_TESTS) $(S8_W32_TESTS) $(TX_W32_TESTS)

# Transmit lane counts
# The width-32 transmit testbench and its runs are declared with the transmit
# lane, so they take the count options here, by target. The full-width
# transmit tests measure targets and count nothing.
$(BUILD)/tx32/sim: TX_SOURCES += $(VL_COV_FLAGS)
$(BUILD)/test/tx32/%.res: RUN_FLAGS += $(COV_RUN_FLAGS)
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_PLAN    := doc/test_plan.rst

coverage: FORCE
	@rm -rf $(COV_DIR)
	@mkdir -p $(COV_DIR)
	@known=$$(sed -e 's/[[:space:]]*\#.*//' $(KNOWN_LIST) 2>/dev/null | awk 'NF { print $$1 }'); \
	files=""; missing=0; \
	for name in $(COV_RUNS); do \
	  data=$(BUILD)/test/$$name.dat; \
	  if [ -s $$data ]; then files="$$files $$data"; \
	  elif grep -q -x -F "$$name" <<< "$$known"; then echo "coverage: no counts from $$name, a known issue"; \
	  else echo "coverage: no counts from $$name ($$data)"; missing=1; fi; \
	done; \
	[ $$missing -eq 0 ] || { echo "coverage: FAILED, counts missing, run make test first"; exit 1; }; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$files > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; echo "coverage: FAILED, merge"; exit 1; }
	@verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  > $(COV_DIR)/annotate.log 2>&1 || { cat $(COV_DIR)/annotate.log; echo "coverage: FAILED, annotation"; exit 1; }
	@python3 dv/coverage/report.py --data $(COV_DIR)/merged.dat --exclusions $(COV_EXCLUDE) \
	  --plan $(COV_PLAN) --units "$(COV_UNITS)" --misses $(COV_DIR)/misses.txt | tee $(COV_DIR)/report.txt

# ---- Elaboration -------------------------------------------------------------

elab: $(foreach w,$(WIDTHS),elab-$(w) elab-states8-$(w)) boundary elab-tx

elab-tx: $(foreach w,$(WIDTHS),elab-tx-$(w))

# At LANE_WIDTH=32 the design is flattened, so a loop through several modules
# is found too. At full width every module is checked once in its own
# hierarchy, because the flattened lane takes too long for CI and its
# module-crossing paths are the ones already checked at 32. The slang front
# end ties a variable that is never assigned to x through a buffer, which check
# does not report, so those buffers are listed from the netlist as read.
ELAB_READ_32  := 
ELAB_FLAT_32  := flatten;
ELAB_READ_224 := --keep-hierarchy --disable-instance-caching=false
ELAB_FLAT_224 :=
# The eight-state build is read with its parameter set by the front end,
# which gives the same netlist as chparam on a default read.
# Arguments: width, further front end options, file name tag
elab_script = read_slang -D SYNTHESIS --top dm_lane -G LANE_WIDTH=$(1) $(2) $(ELAB_READ_$(1)) \
                $(call f_opt,$(RTL_F)); \
              write_rtlil $(BUILD)/elab/read_$(3).il; \
              hierarchy -check -top dm_lane; \
              proc; \
              $(ELAB_FLAT_$(1)) \
              opt_clean; \
              tee -o $(BUILD)/elab/stat_$(3).txt stat; \
              select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$_DLATCH_* t:$$_DLATCHSR_*; \
              check -assert

UNDRIVEN = awk '/^ *cell \$$buf / { buf = 1; a = ""; next } \
                buf && /connect \\A / { a = $$3 } \
                buf && /connect \\Y / { y = $$3 " " $$4 } \
                /^ *end$$/ { if (buf && a ~ /^[0-9]+.x+$$/) print "undriven: " y; buf = 0 }'

# Arguments: width, further front end options, file name tag, name in messages
define elab_run
@mkdir -p $(BUILD)/elab
@if yosys -q -l $(BUILD)/elab/elab_$(3).log -p '$(call elab_script,$(1),$(2),$(3))' > /dev/null 2>&1 \
    && ! $(UNDRIVEN) $(BUILD)/elab/read_$(3).il | tee -a $(BUILD)/elab/elab_$(3).log | grep -q .; then \
  echo "elab $(4): $$(grep -c '^=== ' $(BUILD)/elab/stat_$(3).txt) modules," \
    "$$(awk '/^ +[0-9]+ +cells$$/ { cells = $$1 } END { print cells }' $(BUILD)/elab/stat_$(3).txt) cells," \
    "no latch, loop, undriven or multiply driven net"; \
else \
  grep -E -A3 '^(ERROR|Warning|undriven:)|error:' $(BUILD)/elab/elab_$(3).log | head -n 40; \
  echo "elab $(4): FAILED, log $(BUILD)/elab/elab_$(3).log"; exit 1; \
fi
endef

elab-%: FORCE
	$(call elab_run,$*,,$*,LANE_WIDTH=$*)

elab-states8-%: FORCE
	$(call elab_run,$*,-G MLSE_STATES=8,states8_$*,LANE_WIDTH=$* MLSE_STATES=8)

# The transmit lane is flattened at both widths. It takes seconds at full
# width, and a loop that runs through several of its units is then found at
# both widths.
TX_ELAB_SCRIPT = read_slang -D SYNTHESIS --top dm_tx_lane -G LANE_WIDTH=$* $(call f_opt,$(TX_RTL_F)); \
                 write_rtlil $(BUILD)/elab/tx_read_$*.il; \
                 hierarchy -check -top dm_tx_lane; \
                 proc; \
                 flatten; \
                 opt_clean; \
                 tee -o $(BUILD)/elab/tx_stat_$*.txt stat; \
                 select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$_DLATCH_* t:$$_DLATCHSR_*; \
                 check -assert

elab-tx-%: FORCE
	@mkdir -p $(BUILD)/elab
	@if yosys -q -l $(BUILD)/elab/tx_elab_$*.log -p '$(TX_ELAB_SCRIPT)' > /dev/null 2>&1 \
	    && ! $(UNDRIVEN) $(BUILD)/elab/tx_read_$*.il | tee -a $(BUILD)/elab/tx_elab_$*.log | grep -q .; then \
	  echo "elab dm_tx_lane LANE_WIDTH=$*: $$(grep -c '^=== ' $(BUILD)/elab/tx_stat_$*.txt) modules," \
	    "$$(awk '/^ +[0-9]+ +cells$$/ { cells = $$1 } END { print cells }' $(BUILD)/elab/tx_stat_$*.txt) cells," \
	    "no latch, loop, undriven or multiply driven net"; \
	else \
	  grep -E -A3 '^(ERROR|Warning|undriven:)|error:' $(BUILD)/elab/tx_elab_$*.log | head -n 40; \
	  echo "elab dm_tx_lane LANE_WIDTH=$*: FAILED, log $(BUILD)/elab/tx_elab_$*.log"; exit 1; \
	fi

# ---- Formal ------------------------------------------------------------------

# SymbiYosys proofs on single units at small sizes, one harness and .sby file
# per property set in dv/formal. A proof passes only when sby reports PASS, so
# a failed, undecided or timed-out proof, a missing tool or a missing file
# fails the target. The result line gives the engine, the induction depth or
# bound, and the run time.
FORMAL_DIR     := dv/formal
FORMAL_PROOFS  := mlse_modulo8 ffe_swap ffe_owner seq_progress stream_order path_select tx_commit tx_stream tx_ffe_set tx_pd_table tx_underflow tx_flow tx_ffe_first tx_pd_last mlse_table
FORMAL_TIMEOUT ?= 600

# A proof listed here is reported with its result but does not fail the
# target. mlse_modulo8 runs past FORMAL_TIMEOUT at the product metric width,
# a known issue, and the stage checker compares every step with exact
# metrics in simulation.
FORMAL_KNOWN   := mlse_modulo8
FORMAL_JOBS    ?= 2

formal: FORCE
	@rm -rf $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) \
	  $(foreach p,$(FORMAL_PROOFS),$(BUILD)/formal/$(p).res) || true
	@fail=0; \
	for name in $(FORMAL_PROOFS); do \
	  result=$$(cat $(BUILD)/formal/$$name.res 2>/dev/null || echo "FAIL no result"); \
	  known=""; \
	  case " $(FORMAL_KNOWN) " in *" $$name "*) known=" (known issue)";; esac; \
	  case "$$result" in PASS*) ;; *) [ -n "$$known" ] || fail=$$((fail + 1));; esac; \
	  printf '%-5s formal/%-14s %s%s\n' "$${result%% *}" $$name "$${result#* }" "$$known"; \
	done; \
	[ $$fail -eq 0 ]

$(BUILD)/formal/%.res: FORCE
	@mkdir -p $(@D)
	@rm -rf $(BUILD)/formal/$* $@
	@sby_file=$(FORMAL_DIR)/$*.sby; \
	if ! command -v sby > /dev/null || ! command -v yosys > /dev/null; then echo "FAIL sby or yosys missing" > $@; exit 0; fi; \
	if [ ! -f $$sby_file ]; then echo "FAIL $$sby_file missing" > $@; exit 0; fi; \
	mode=$$(awk '$$1 == "mode" { print $$2 }' $$sby_file); \
	depth=$$(awk '$$1 == "depth" { print $$2 }' $$sby_file); \
	engine=$$(awk '/^\[engines\]/ { getline; print; exit }' $$sby_file); \
	case "$$mode" in \
	  prove) kind="unbounded, $$engine$${depth:+, induction depth $$depth}";; \
	  bmc)   kind="bounded to depth $$depth, $$engine";; \
	  *)     echo "FAIL unknown mode '$$mode' in $$sby_file" > $@; exit 0;; \
	esac; \
	start=$$(date +%s); rc=0; \
	( cd $(FORMAL_DIR) && timeout -k 10 $(FORMAL_TIMEOUT) sby -f $*.sby -d $(abspath $(BUILD))/formal/$* ) \
	  > $(BUILD)/formal/$*.log 2>&1 || rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(awk '{ print $$1; exit }' $(BUILD)/formal/$*/status 2>/dev/null || true); \
	if [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then echo "FAIL time-out after $(FORMAL_TIMEOUT) s ($$kind)" > $@; \
	elif [ $$rc -ne 0 ] || [ "$$status" != PASS ]; then \
	  echo "FAIL $${status:-ERROR}, rc $$rc, log $(BUILD)/formal/$*.log ($$kind)" > $@; \
	else echo "PASS $$kind, $$seconds s" > $@; fi
# ---- Paths between units -----------------------------------------------------

# make synth times every unit alone, so a path through logic on both sides of
# a unit boundary is not timed there. The check reads the lane at width 32
# with its hierarchy kept and lists every unit output bit that feeds another
# unit and is not driven by a flip-flop, looking through wires, submodules and
# ports passed through from a registered source. It fails on a port missing
# from syn/boundary_exceptions.txt and on an exception that no longer occurs.
# make boundary-timing then times the paths through the listed ports.
BOUNDARY_DIR    := $(BUILD)/boundary
BOUNDARY_SCRIPT  = read_slang -D SYNTHESIS --top dm_lane -G LANE_WIDTH=32 --keep-hierarchy \
                   --disable-instance-caching=false $(call f_opt,$(RTL_F)); \
                   hierarchy -check -top dm_lane; proc; write_json $(BOUNDARY_DIR)/lane_w32.json

boundary: FORCE
	@mkdir -p $(BOUNDARY_DIR)
	@yosys -q -l $(BOUNDARY_DIR)/read.log -p '$(BOUNDARY_SCRIPT)' > /dev/null 2>&1 \
	  || { grep -E -A3 '^ERROR|error:' $(BOUNDARY_DIR)/read.log | head -n 20; \
	       echo "boundary: FAILED, log $(BOUNDARY_DIR)/read.log"; exit 1; }
	@rc=0; python3 syn/boundary.py $(BOUNDARY_DIR)/lane_w32.json syn/boundary_exceptions.txt dm_lane \
	  > $(BOUNDARY_DIR)/boundary.md 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ]; then tail -n 1 $(BOUNDARY_DIR)/boundary.md; \
	else grep -E 'NOT LISTED|STALE|Error|error' $(BOUNDARY_DIR)/boundary.md | head -n 40; \
	  tail -n 1 $(BOUNDARY_DIR)/boundary.md; echo "boundary: FAILED, report $(BOUNDARY_DIR)/boundary.md"; exit 1; fi

# ---- Synthesis ---------------------------------------------------------------

# Every run takes the stock flow's synthesis step and then syn/report.tcl,
# which prints area and the worst setup path of every unit. The per-module
# table comes from the flow's own statistics.
SYN_THREADS ?= 4

# MLSE_STATES=8 runs a wrapper with a STATES parameter in the eight-state
# build under its own run name. syn/config.mk takes the count from
# SYN_STATES, which is left out of four-state runs so that they match the
# runs made before the parameter existed. The lane tops stay four-state
# outside the netlist test and xcheck-lane.
MLSE_STATES ?= 4
ifeq ($(filter 4 8,$(MLSE_STATES)),)
$(error MLSE_STATES must be 4 or 8)
endif
syn_states_tag = $(if $(filter-out 4,$(MLSE_STATES)),states$(MLSE_STATES))
syn_states_env = $(if $(syn_states_tag),SYN_STATES=$(MLSE_STATES))

SYN_FLOW     = $(MAKE) --no-print-directory -C $(FLOW_HOME) NUM_CORES=$(SYN_THREADS) \
               DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(BUILD))/synth/orfs
SYN_AREA     = awk '/^=== / { module = $$2 } / cells$$/ && NF == 3 { cells = $$1 } \
                    /Chip area for module/ { printf "| %s | %d | %.1f |\n", module, cells, $$NF }'
SYN_USAGE    = /usr/bin/time -f '%e %M'
syn_name     = $(1)_w$(2)$(if $(3),_$(3))

# Arguments: top, width, sources, "time" to time it, run tag
define syn_run
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/synth
	@echo "synth $(call syn_name,$(1),$(2),$(5)): log $(BUILD)/synth/$(call syn_name,$(1),$(2),$(5)).log"
	@SYN_TOP=$(1) SYN_WIDTH=$(2) SYN_SRCS="$(3)" SYN_TAG=$(5) $(syn_states_env) \
	  $(SYN_USAGE) -o $(BUILD)/synth/usage_$(call syn_name,$(1),$(2),$(5)).txt \
	  $(SYN_FLOW) synth > $(BUILD)/synth/$(call syn_name,$(1),$(2),$(5)).log 2>&1 \
	  || { tail -n 30 $(BUILD)/synth/$(call syn_name,$(1),$(2),$(5)).log; \
	       echo "synth $(call syn_name,$(1),$(2),$(5)): FAILED"; exit 1; }
	@echo "Area per module (each module counted once):"
	@echo "| module | cells | area (um2) |"
	@echo "|---|---|---|"
	@$(SYN_AREA) $(BUILD)/synth/orfs/reports/asap7/$(call syn_name,$(1),$(2),$(5))/base/synth_stat.txt \
	  | tee $(BUILD)/synth/area_$(call syn_name,$(1),$(2),$(5)).md
	$(if $(4),$(call syn_time,$(1),$(2),$(5)))
endef

define syn_time
	@echo "Area and worst setup path per unit, slow corner, 2080 ps, data pins only:"
	@SYN_TOP=$(1) SYN_WIDTH=$(2) SYN_TAG=$(3) SYN_OUT=$(abspath $(BUILD))/synth \
	  $(SYN_USAGE) -o $(BUILD)/synth/usage_report_$(call syn_name,$(1),$(2),$(3)).txt \
	  timeout $(SYN_STA_TIMEOUT) $(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/report.tcl \
	  > $(BUILD)/synth/report_$(call syn_name,$(1),$(2),$(3)).log 2>&1 \
	  || { tail -n 30 $(BUILD)/synth/report_$(call syn_name,$(1),$(2),$(3)).log; \
	       echo "synth $(call syn_name,$(1),$(2),$(3)): timing FAILED"; exit 1; }
	@grep -E '^(\||ports:)' $(BUILD)/synth/report_$(call syn_name,$(1),$(2),$(3)).log \
	  | tee $(BUILD)/synth/timing_$(call syn_name,$(1),$(2),$(3)).md
endef

SYN_STA_TIMEOUT ?= 1800

# ---- Unit by unit ------------------------------------------------------------

# The complete lane at full width is several million cells, too large for one
# run on this machine, so make synth takes every unit on its own behind a
# flat-port wrapper and prints one table. A unit is one line below, with its
# name, wrapper, width, stubs and any sources beyond the lane list. A stub
# (syn/<module>_stub.sv) stands in for a replicated module, so the run gives
# the logic the copies share. Units run one at a time, and a unit runs again
# only when one of its sources changes. With MLSE_STATES=8 a unit whose
# wrapper has a STATES parameter gets its own run and row, and the others
# keep their four-state ones.
SYN_ROWS :=
syn_tag   = $(if $(strip $(1)),shared)
syn_unit_states = $(if $(shell grep -l 'parameter *int *STATES' syn/$(1).sv 2> /dev/null),$(syn_states_tag))
syn_unit_tag    = $(subst $(space),_,$(strip $(call syn_tag,$(1)) $(call syn_unit_states,$(2))))
syn_unit_file   = $(BUILD)/synth/unit_$(1)$(if $(call syn_unit_states,$(2)),_$(syn_states_tag)).md
syn_srcs  = $(filter-out $(foreach m,$(1),%/$(m).sv),$(RTL_SRCS)) \
            $(filter-out $(RTL_SRCS),$(abspath $(wildcard $(2)))) \
            $(abspath $(foreach m,$(1),syn/$(m)_stub.sv) syn/$(3).sv)

define syn_unit
SYN_ROWS += $(call syn_unit_file,$(1),$(2))
.PHONY: synth-unit-$(1)
synth-unit-$(1): $(call syn_unit_file,$(1),$(2))
$(call syn_unit_file,$(1),$(2)): $(wildcard $(RTL_SRCS) $(5)) $(foreach m,$(4),syn/$(m)_stub.sv) \
                             syn/$(2).sv syn/config.mk syn/report.tcl syn/unit_row.sh
	@rm -rf $(BUILD)/synth/orfs/{logs,objects,reports,results}/asap7/$(call syn_name,$(2),$(3),$(call syn_unit_tag,$(4),$(2)))
	$$(call syn_run,$(2),$(3),$$(call syn_srcs,$(4),$(5),$(2)),time,$(call syn_unit_tag,$(4),$(2)))
	@syn/unit_row.sh "$(1)" $(BUILD)/synth/timing_$(call syn_name,$(2),$(3),$(call syn_unit_tag,$(4),$(2))).md \
	  "$(if $(4),shared logic with $(4) stubbed$(comma) )whole unit at width $(3)$(if $(call syn_unit_states,$(2)),$(comma) $(MLSE_STATES) states)" > $$@
endef
syn_unit_line = $(eval $(call syn_unit,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip $(4)),$(strip $(5))))

# A replicated unit is timed as one slice by synth-ffe or synth-mlse, which
# are not rerun here, and its row multiplies the figure in the README
# measured results by the count. The MLSE figure covers one block together
# with the logic the blocks share at width 32, so that share is taken off
# first. The share is the dm_mlse row of synth-mlse-shared, which leaves out
# the input loads that the stubbed block keeps.
#
#   build   synth-mlse                       synth-mlse-shared
#   4       1,113,293 cells  133,000.6 um2   10,105 cells  3,007.2 um2
#   8       3,357,294 cells  390,592.0 um2   26,543 cells  8,699.1 um2
#
# A row with a state count is used only in that build, and an eight-state
# row file carries the build in its name.
define syn_given
ifneq ($(if $(2),$(filter $(2),$(MLSE_STATES)),both),)
SYN_ROWS += $(BUILD)/synth/unit_$(1)$(if $(2),$(if $(syn_states_tag),_$(syn_states_tag))).md
$(BUILD)/synth/unit_$(1)$(if $(2),$(if $(syn_states_tag),_$(syn_states_tag))).md: Makefile syn/unit_row.sh
	@mkdir -p $$(@D)
	@syn/unit_row.sh "$(1)" - "$(7)" $(3) $(4) $(5) $(6) > $$@
endif
endef
syn_given_line = $(eval $(call syn_given,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip $(4)),$(strip $(5)),$(strip $(6)),$(strip $(7))))

comma := ,
empty :=
space := $(empty) $(empty)

#                   name         wrapper              width  stubs          sources beyond the lane list
$(call syn_unit_line, ingress,     dm_ingress_wrap,     224,   ,              )
$(call syn_unit_line, ffe_shared,  dm_ffe_wrap,         224,   dm_ffe_slice,  )
$(call syn_unit_line, slicer,      dm_slicer_wrap,      224,   ,              )
$(call syn_unit_line, decoder,     dm_decoder_wrap,     224,   ,              )
$(call syn_unit_line, stream,      dm_stream_out_wrap,  224,   ,              )
$(call syn_unit_line, regs,        dm_regs_wrap,        224,   ,              )
$(call syn_unit_line, level,       dm_level_est_wrap,   224,   ,              )
$(call syn_unit_line, mlse_shared, dm_mlse_wrap,        224,   dm_mlse_block, )
$(call syn_unit_line, cdr,         dm_cdr_wrap,         224,   ,              )
$(call syn_unit_line, adapt,       dm_adapt_wrap,       224,   ,              )
$(call syn_unit_line, seq,         dm_seq_wrap,         224,   ,              )
$(call syn_unit_line, tical,       dm_tical_wrap,       224,   ,              rtl/tical/*.sv rtl/if/dm_tical_csr_if.sv)
$(call syn_unit_line, monitor,     dm_monitor_wrap,     224,   ,              rtl/monitor/*.sv rtl/if/dm_monitor_csr_if.sv)

# The transmit units read the transmit file list beside the receive one.
$(call syn_unit_line, tx_stream_in, dm_tx_stream_in_wrap, 224, ,             $(TX_SRCS))
$(call syn_unit_line, tx_encoder,  dm_tx_encoder_wrap,  224,   ,              $(TX_SRCS))
$(call syn_unit_line, tx_ffe,      dm_tx_ffe_wrap,      224,   ,              $(TX_SRCS))
$(call syn_unit_line, tx_predist,  dm_tx_predist_wrap,  224,   ,              $(TX_SRCS))
$(call syn_unit_line, tx_out,      dm_tx_out_wrap,      224,   ,              $(TX_SRCS))
$(call syn_unit_line, tx_regs,     dm_tx_regs_wrap,     224,   ,              $(TX_SRCS))

#                    name           states  count  cells    area (um2)  slack (ps)  how
$(call syn_given_line, ffe_positions,  ,       224,   15623,   1734.3,     1123,       one position from synth-ffe times 224)
$(call syn_given_line, mlse_blocks,    4,      7,     1103188, 129993.4,   285,        one block from synth-mlse less its shared logic times 7)
$(call syn_given_line, mlse_blocks,    8,      7,     3330751, 381892.9,   268,        one eight-state block from synth-mlse less its shared logic times 7)

# The transmit lane gets a table and a total of its own.
TX_SYN_ROWS := $(filter $(BUILD)/synth/unit_tx_%,$(SYN_ROWS))
SYN_ROWS    := $(filter-out $(TX_SYN_ROWS),$(SYN_ROWS))

# Arguments: rows, table file
define syn_table
	@echo "| unit | cells | area (um2) | worst slack (ps) | how |"
	@echo "|---|---|---|---|---|"
	@cat $(1) | tee $(2)
	@awk -F'|' '{ cells += $$3; area += $$4; gsub(/ /, "", $$5); \
	              if ($$5 != "-" && (worst == "" || $$5 + 0 < worst + 0)) worst = $$5 } \
	            END { printf "| total | %d | %.1f | %s | sum of the rows |\n", cells, area, worst }' $(2)
endef

# Both boundary checks read the lane top, which is always taken in the
# four-state build, so an eight-state run leaves them out and says so.
syn_boundary_skip = echo "synth: $(1) reads the four-state lane and is left out with MLSE_STATES=$(MLSE_STATES)"

synth: FORCE
	@$(if $(syn_states_tag),$(call syn_boundary_skip,boundary),$(MAKE) --no-print-directory boundary)
	@$(MAKE) --no-print-directory -j1 $(SYN_ROWS) $(TX_SYN_ROWS)
	@echo "Area and worst setup slack per unit, slow corner, 2080 ps, data pins only$(if $(syn_states_tag),$(comma) $(MLSE_STATES) states):"
	$(call syn_table,$(SYN_ROWS),$(BUILD)/synth/units$(if $(syn_states_tag),_$(syn_states_tag)).md)
	@echo "Transmit lane, same conditions:"
	$(call syn_table,$(TX_SYN_ROWS),$(BUILD)/synth/tx_units.md)
	@$(if $(syn_states_tag),$(call syn_boundary_skip,boundary-timing),$(MAKE) --no-print-directory boundary-timing)

# ---- Timing between units ---------------------------------------------------

# The lane is mapped at width 32 with the flow settings, every unit instance
# kept, so the unit ports are hierarchical pins of the netlist. To keep the run
# small the MLSE block is replaced by its load-enabled input registers
# (syn/dm_mlse_block_front.sv). OpenSTA then reports the worst setup path
# through every bit of every port in syn/boundary_exceptions.txt, and
# syn/boundary_timing.py checks the figures.
BOUNDARY_TIMING_DIR  := $(BUILD)/boundary_timing
BOUNDARY_TIMING_NICK := dm_lane_w32_boundary
BOUNDARY_TIMING_RES  := $(BUILD)/synth/orfs/results/asap7/$(BOUNDARY_TIMING_NICK)/base
BOUNDARY_TIMING_SRCS  = $(filter-out %/dm_mlse_block.sv,$(RTL_SRCS)) $(abspath syn/dm_mlse_block_front.sv)

$(BOUNDARY_TIMING_RES)/1_2_yosys.v: $(wildcard $(RTL_SRCS)) syn/dm_mlse_block_front.sv syn/config.mk \
                                     syn/canonicalize.tcl
	@rm -rf $(BUILD)/synth/orfs/{logs,objects,reports,results}/asap7/$(BOUNDARY_TIMING_NICK)
	$(call syn_run,dm_lane,32,$(BOUNDARY_TIMING_SRCS),,boundary)

boundary-timing: $(BOUNDARY_TIMING_RES)/1_2_yosys.v FORCE
	@$(MAKE) --no-print-directory boundary
	@mkdir -p $(BOUNDARY_TIMING_DIR)
	@rm -f $(BOUNDARY_TIMING_DIR)/paths.txt
	@echo "boundary-timing: log $(BOUNDARY_TIMING_DIR)/sta.log"
	@SYN_TOP=dm_lane SYN_WIDTH=32 SYN_TAG=boundary \
	  $(SYN_FLOW) print-LIB_FILES 2> /dev/null | sed -n 's/^LIB_FILES: //p' > $(BOUNDARY_TIMING_DIR)/libs.txt
	@test -n "$$(tr -d ' ' < $(BOUNDARY_TIMING_DIR)/libs.txt)" || { echo "boundary-timing: no LIB_FILES from the flow"; exit 1; }
	@BOUNDARY_LIBS="$$(cat $(BOUNDARY_TIMING_DIR)/libs.txt)" \
	  BOUNDARY_NETLIST=$(BOUNDARY_TIMING_RES)/1_2_yosys.v BOUNDARY_SDC=syn/constraint.sdc \
	  BOUNDARY_EXCEPTIONS=syn/boundary_exceptions.txt BOUNDARY_OUT=$(BOUNDARY_TIMING_DIR)/paths.txt \
	  $(SYN_USAGE) -o $(BOUNDARY_TIMING_DIR)/usage_sta.txt \
	  timeout $(SYN_STA_TIMEOUT) sta -no_splash -exit syn/boundary_timing.tcl \
	  > $(BOUNDARY_TIMING_DIR)/sta.log 2>&1 \
	  || { tail -n 30 $(BOUNDARY_TIMING_DIR)/sta.log; echo "boundary-timing: STA FAILED"; exit 1; }
	@python3 syn/boundary_timing.py $(BOUNDARY_TIMING_DIR)/paths.txt syn/boundary_exceptions.txt \
	  | tee $(BOUNDARY_TIMING_DIR)/boundary_timing.md

# MLSE_STATES=8 runs any of the targets below in the eight-state build under
# its own run name.
synth-acs: FORCE
	$(call syn_run,dm_mlse_acs_wrap,32,$(abspath rtl/pkg/dm_pkg.sv rtl/mlse/dm_mlse_acs.sv \
	  syn/dm_mlse_acs_wrap.sv),time,$(syn_states_tag))
	@echo "ACS step delay: the arrival above runs from the launch register clock through one step to the capture register."
	@echo "Worst arrival per launch and capture bank:"
	@SYN_TOP=dm_mlse_acs_wrap SYN_WIDTH=32 SYN_TAG=$(syn_states_tag) \
	  $(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/acs_paths.tcl \
	  > $(BUILD)/synth/acs_paths_$(call syn_name,dm_mlse_acs_wrap,32,$(syn_states_tag)).log 2>&1 \
	  || { tail -n 30 $(BUILD)/synth/acs_paths_$(call syn_name,dm_mlse_acs_wrap,32,$(syn_states_tag)).log; \
	       echo "synth-acs: bank timing FAILED"; exit 1; }
	@grep '^acs:' $(BUILD)/synth/acs_paths_$(call syn_name,dm_mlse_acs_wrap,32,$(syn_states_tag)).log \
	  | tee $(BUILD)/synth/acs_paths_$(call syn_name,dm_mlse_acs_wrap,32,$(syn_states_tag)).md

synth-mlse: FORCE
	$(call syn_run,dm_mlse_wrap,32,$(abspath rtl/pkg/dm_pkg.sv rtl/if/dm_ffe_if.sv rtl/if/dm_decision_if.sv \
	  rtl/if/dm_csr_if.sv rtl/if/dm_level_if.sv rtl/mlse/dm_mlse_acs.sv rtl/mlse/dm_mlse_bm.sv \
	  rtl/mlse/dm_mlse_stage.sv rtl/mlse/dm_mlse_traceback.sv rtl/mlse/dm_mlse_block.sv rtl/mlse/dm_mlse.sv \
	  syn/dm_mlse_wrap.sv),time,$(syn_states_tag))

# The logic the blocks share, with the block stubbed, at the width of
# synth-mlse. The flow does not track syn/, so the old results are removed.
MLSE_SHARED_TAG = $(subst $(space),_,$(strip shared $(syn_states_tag)))

synth-mlse-shared: FORCE
	@rm -rf $(BUILD)/synth/orfs/{logs,objects,reports,results}/asap7/dm_mlse_wrap_w32_$(MLSE_SHARED_TAG)
	$(call syn_run,dm_mlse_wrap,32,$(abspath rtl/pkg/dm_pkg.sv rtl/if/dm_ffe_if.sv rtl/if/dm_decision_if.sv \
	  rtl/if/dm_csr_if.sv rtl/if/dm_level_if.sv syn/dm_mlse_block_stub.sv rtl/mlse/dm_mlse.sv \
	  syn/dm_mlse_wrap.sv),time,$(MLSE_SHARED_TAG))

synth-level: FORCE
	$(call syn_run,dm_level_est_wrap,32,$(abspath rtl/pkg/dm_pkg.sv rtl/if/dm_decision_if.sv \
	  rtl/if/dm_level_host_if.sv rtl/if/dm_level_if.sv rtl/level/dm_level_est.sv \
	  syn/dm_level_est_wrap.sv),time,$(syn_states_tag))

# One step's branch metrics between registers, in the squared form the MLSE
# is built with and without the squarer (syn/dm_mlse_bm_abs.sv, an area
# comparison that no RTL uses). The u_bm row of each run is the metric logic
# alone. The old results are removed, because the flow does not track syn/.
BM_SRCS    := $(abspath rtl/pkg/dm_pkg.sv rtl/mlse/dm_mlse_bm.sv syn/dm_mlse_bm_abs.sv syn/dm_mlse_bm_wrap.sv)
BM_FORMS   := squared absolute
bm_tag      = $(if $(syn_states_tag),$(syn_states_tag)_)$(1)

synth-bm-squared:  SYN_FLOW += VERILOG_TOP_PARAMS="STATES $(MLSE_STATES) ABSOLUTE 0"
synth-bm-absolute: SYN_FLOW += VERILOG_TOP_PARAMS="STATES $(MLSE_STATES) ABSOLUTE 1"

synth-bm: FORCE
	@for form in $(BM_FORMS); do $(MAKE) --no-print-directory synth-bm-$$form || exit 1; done

$(addprefix synth-bm-,$(BM_FORMS)): synth-bm-%: FORCE
	@rm -rf $(BUILD)/synth/orfs/{logs,objects,reports,results}/asap7/dm_mlse_bm_wrap_w1_$(call bm_tag,$*)
	$(call syn_run,dm_mlse_bm_wrap,1,$(BM_SRCS),time,$(call bm_tag,$*))

# One FFE position between launch registers. The lane maps the slice once for
# all positions, so the u_slice row is the figure per position. The flow does
# not track syn/, so the old results are removed to pick up a settings change.
FFE_SLICE_SRCS := $(abspath rtl/pkg/dm_pkg.sv rtl/ffe/dm_ffe_compress42.sv rtl/ffe/dm_ffe_round.sv \
                    rtl/ffe/dm_ffe_slice.sv syn/dm_ffe_slice_wrap.sv)

synth-ffe: FORCE
	@rm -rf $(BUILD)/synth/orfs/{logs,objects,reports,results}/asap7/dm_ffe_slice_wrap_w1
	$(call syn_run,dm_ffe_slice_wrap,1,$(FFE_SLICE_SRCS),time)

# ---- Layout ------------------------------------------------------------------

# The stock flow lays out one unit behind its synthesis wrapper from the same
# config.mk and constraint.sdc, each in its own folder under build/pnr. The
# full lane is far beyond one run on this machine, so every unit runs at a
# width that keeps it under about 40,000 cells. Runs go one at a time, and
# syn/pnr_report.tcl adds the slack of each corner after the flow finishes.
# Outside CI.
PNR_THREADS ?= 3
pnr_flow     = $(MAKE) --no-print-directory -C $(FLOW_HOME) NUM_CORES=$(PNR_THREADS) \
               DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(BUILD))/pnr/$(1)
pnr_tag      = $(subst $(space),_,$(strip $(call syn_tag,$(1)) $(if $(2),states$(2))))
pnr_size     = $(1) $(if $(filter dm_lane,$(1)),LANE_WIDTH,LANES)=$(2)$(if $(4), STATES=$(4))$(if $(3), $(3) stubbed)
pnr_env      = SYN_TOP=$(2) SYN_WIDTH=$(3) SYN_TAG=$(call pnr_tag,$(4),$(6)) $(if $(6),SYN_STATES=$(6)) \
               SYN_SRCS="$(call syn_srcs,$(4),$(5),$(2))"
PNR_UNITS   :=

# Arguments: name, wrapper, width, stubs, sources beyond the lane list, states
define pnr_unit
PNR_UNITS += $(1)
pnr_wrapper_$(1) := $(2)
pnr_width_$(1)   := $(3)
pnr_stubs_$(1)   := $(4)
pnr_extra_$(1)   := $(5)
pnr_states_$(1)  := $(6)
.PHONY: pnr-$(1)
pnr-$(1): FORCE
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(BUILD)/pnr/$(1)
	@mkdir -p $(BUILD)/pnr/$(1)
	@printf 'unit     %s\nsize     %s\nnickname %s\ncommand  %s\n' "$(1)" \
	  "$(call pnr_size,$(2),$(3),$(4),$(6))" \
	  "$(call syn_name,$(2),$(3),$(call pnr_tag,$(4),$(6)))" "make pnr-$(1)" > $(BUILD)/pnr/$(1)/run.txt
	@echo "pnr $(1): log $(BUILD)/pnr/$(1)/flow.log"
	@$(call pnr_env,$(1),$(2),$(3),$(4),$(5),$(6)) $(SYN_USAGE) -o $(BUILD)/pnr/$(1)/usage.txt \
	  $(call pnr_flow,$(1)) finish > $(BUILD)/pnr/$(1)/flow.log 2>&1 \
	  || { tail -n 30 $(BUILD)/pnr/$(1)/flow.log; echo "pnr $(1): FAILED"; exit 1; }
	@$(call pnr_env,$(1),$(2),$(3),$(4),$(5),$(6)) \
	  $(call pnr_flow,$(1)) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl > $(BUILD)/pnr/$(1)/report.log 2>&1 \
	  || { tail -n 30 $(BUILD)/pnr/$(1)/report.log; echo "pnr $(1): report FAILED"; exit 1; }
	@syn/pnr_table.sh $(BUILD)/pnr/$(1)
endef
pnr_unit_line = $(eval $(call pnr_unit,$(strip $(1)),$(strip $(2)),$(strip $(3)),$(strip $(4)),$(strip $(5)),$(strip $(6))))

# An MLSE block repeats one stage of branch metrics and two ACS steps
# (dm_mlse_stage) 32 times, so the stage is laid out on its own beside the
# single ACS step and the logic the blocks share.
#                   name          wrapper              width  stubs          sources beyond the lane list
$(call pnr_unit_line, level,        dm_level_est_wrap,   32,    ,              )
$(call pnr_unit_line, decoder,      dm_decoder_wrap,     32,    ,              )
$(call pnr_unit_line, mlse_acs,     dm_mlse_acs_wrap,    1,     ,              )
$(call pnr_unit_line, mlse_stage,   dm_mlse_stage_wrap,  1,     ,              )
$(call pnr_unit_line, stream,       dm_stream_out_wrap,  32,    ,              )
$(call pnr_unit_line, slicer,       dm_slicer_wrap,      32,    ,              )
$(call pnr_unit_line, mlse_shared,  dm_mlse_wrap,        32,    dm_mlse_block, )
$(call pnr_unit_line, ffe_shared,   dm_ffe_wrap,         32,    dm_ffe_slice,  )
$(call pnr_unit_line, ffe_position, dm_ffe_slice_wrap,   1,     ,              )
$(call pnr_unit_line, ingress,      dm_ingress_wrap,     32,    ,              )
$(call pnr_unit_line, cdr,          dm_cdr_wrap,         32,    ,              )
$(call pnr_unit_line, adapt,        dm_adapt_wrap,       32,    dm_adapt_taps, )
$(call pnr_unit_line, adapt_taps,   dm_adapt_taps_wrap,  1,     ,              )
$(call pnr_unit_line, tical_engine, dm_tical_wrap,       32,    dm_tical_measure, rtl/tical/*.sv rtl/if/dm_tical_csr_if.sv)
$(call pnr_unit_line, tical_measure, dm_tical_measure_wrap, 32, ,              rtl/tical/*.sv rtl/if/dm_tical_csr_if.sv)
$(call pnr_unit_line, monitor,      dm_monitor_wrap,     32,    ,              rtl/monitor/*.sv rtl/if/dm_monitor_csr_if.sv)
$(call pnr_unit_line, seq,          dm_seq_wrap,         32,    ,              )
$(call pnr_unit_line, regs,         dm_regs_wrap,        32,    ,              )
$(call pnr_unit_line, tx_stream_in, dm_tx_stream_in_wrap, 32,  ,              $(TX_SRCS))
$(call pnr_unit_line, tx_encoder,   dm_tx_encoder_wrap,  32,    ,              $(TX_SRCS))
$(call pnr_unit_line, tx_ffe,       dm_tx_ffe_wrap,      32,    ,              $(TX_SRCS))
$(call pnr_unit_line, tx_predist,   dm_tx_predist_wrap,  32,    ,              $(TX_SRCS))
$(call pnr_unit_line, tx_out,       dm_tx_out_wrap,      32,    ,              $(TX_SRCS))
$(call pnr_unit_line, tx_regs,      dm_tx_regs_wrap,     32,    ,              $(TX_SRCS))

# The eight-state MLSE stage and level estimator, the two laid-out units
# whose size grows with the state count. The stage has no smaller setting,
# so it runs at about 100,000 cells, well above the usual 40,000.
#                   name          wrapper              width  stubs  sources  states
$(call pnr_unit_line, level8,       dm_level_est_wrap,   32,    ,      ,        8)
$(call pnr_unit_line, mlse_stage8,  dm_mlse_stage_wrap,  1,     ,      ,        8)

pnr: pnr-gate FORCE
	@rc=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || { echo "pnr-$$unit: FAILED"; rc=1; }; \
	done; \
	syn/pnr_table.sh $(addprefix $(BUILD)/pnr/,$(PNR_UNITS)) | tee $(BUILD)/pnr/units.md || rc=1; \
	exit $$rc

# ---- Layout gate -------------------------------------------------------------

# syn/pnr_table.sh runs on each hand-written report set and must fail with
# exactly the messages in the set's expected.txt, or pass when it is empty.
# Run on all sets at once, it must still print a row for each and fail.
PNR_GATE_DIR  := $(BUILD)/pnr-gate
PNR_GATE_SETS := $(patsubst %/run.txt,%,$(sort $(wildcard dv/tests/cases/pnr/*/run.txt)))

pnr-gate: FORCE
	@mkdir -p $(PNR_GATE_DIR)
	@rc=0; for set in $(PNR_GATE_SETS); do \
	  name=$$(basename $$set); \
	  if syn/pnr_table.sh $$set > $(PNR_GATE_DIR)/$$name.md 2> $(PNR_GATE_DIR)/$$name.err; \
	  then status=pass; else status=fail; fi; \
	  if [[ -s $$set/expected.txt ]]; then expected=fail; else expected=pass; fi; \
	  if [[ $$status == $$expected ]] && cmp -s $$set/expected.txt $(PNR_GATE_DIR)/$$name.err; then \
	    echo "pnr-gate $$name: $$status as expected"; \
	  else \
	    echo "pnr-gate $$name: FAILED ($$status)"; cat $(PNR_GATE_DIR)/$$name.err; rc=1; \
	  fi; \
	done; \
	if syn/pnr_table.sh $(PNR_GATE_SETS) > $(PNR_GATE_DIR)/all.md 2> /dev/null; \
	then status=pass; else status=fail; fi; \
	rows=$$(tail -n +3 $(PNR_GATE_DIR)/all.md | wc -l); \
	if [[ $$status == fail && $$rows == $(words $(PNR_GATE_SETS)) ]]; then \
	  echo "pnr-gate all sets: fail with $$rows rows"; \
	else \
	  echo "pnr-gate all sets: FAILED ($$status with $$rows rows)"; rc=1; \
	fi; \
	exit $$rc

# ---- Netlist test ------------------------------------------------------------

# The lane at width 32 goes through the flow's synthesis step with the
# settings of syn/config.mk, and the lane testbench runs one bit-exact test
# on the netlist. Built with DM_NETLIST, the testbench compares only what the
# ports show. The cells are simulated from models that dv/netlist/gen_cells.sh
# writes from the flow's Liberty files, and the register file macro from its
# model in dv/netlist. MLSE_STATES=8 synthesizes the eight-state lane in its
# own folder, builds the testbench with the eight-state model and runs
# bitexact_mlse_p0 with the arguments of tests_s8.list. Outside CI.
NETLIST_DIR      := $(BUILD)/netlist$(if $(syn_states_tag),_$(syn_states_tag))
NETLIST_RUNS     := $(BUILD)/test/$(notdir $(NETLIST_DIR))
NETLIST_NAME     := $(call syn_name,dm_lane,32,$(syn_states_tag))
NETLIST_V        := $(abspath $(NETLIST_DIR))/orfs/results/asap7/$(NETLIST_NAME)/base/1_2_yosys.v
NETLIST_STAT     := $(abspath $(NETLIST_DIR))/orfs/reports/asap7/$(NETLIST_NAME)/base/synth_stat.txt
NETLIST_SIM      := $(NETLIST_DIR)/sim
NETLIST_TEST     ?= $(if $(syn_states_tag),bitexact_mlse_p0,bitexact_p0)
NETLIST_ARGS      = $(if $(syn_states_tag),$(call s8_test_args,$(1)),$(call test_args,$(1)))
NETLIST_TB_OPT   := $(if $(syn_states_tag),$(S8_OPT))
NETLIST_LABEL    := dm_lane LANE_WIDTH=32$(if $(syn_states_tag), MLSE_STATES=$(MLSE_STATES))
NETLIST_TIMEOUT  ?= 14400
NETLIST_ENV       = SYN_TOP=dm_lane SYN_WIDTH=32 SYN_TAG=$(syn_states_tag) $(syn_states_env) SYN_SRCS="$(RTL_SRCS)"
NETLIST_FLOW      = $(MAKE) --no-print-directory -C $(FLOW_HOME) NUM_CORES=$(SYN_THREADS) \
                    DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(NETLIST_DIR))/orfs
NETLIST_LIBS     := dm_mlse_acs dm_mlse_bm dm_ffe_slice
NETLIST_SPLIT    := $(NETLIST_DIR)/split
NETLIST_LIB_A     = $(foreach m,$(NETLIST_LIBS),$(NETLIST_DIR)/lib_$(m)/lib$(m).a)
NETLIST_SRCS      = $(abspath $(NETLIST_DIR)/netlist.vlt rtl/pkg/dm_pkg.sv dv/netlist/fakeregfile_64x64.sv \
                      $(NETLIST_SPLIT)/lane.v $(foreach m,$(NETLIST_LIBS),$(NETLIST_DIR)/lib_$(m)/$(m).sv) \
                      $(NETLIST_LIB_A))
usage             = awk -F': ' '/Elapsed \(wall/ { wall = $$2 } /Maximum resident/ { kb = $$2 } \
                      END { if (wall == "") exit 1; printf "%s wall, %.1f GB peak\n", wall, kb / 1048576 }' $(1)

$(NETLIST_V): $(RTL_F) $$(wildcard $$(RTL_SRCS)) syn/config.mk syn/constraint.sdc syn/canonicalize.tcl
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(NETLIST_DIR)/orfs
	@mkdir -p $(NETLIST_DIR)
	@echo "synth $(NETLIST_LABEL): log $(NETLIST_DIR)/synth.log"
	@$(NETLIST_ENV) /usr/bin/time -v -o $(NETLIST_DIR)/synth_usage.txt $(NETLIST_FLOW) synth \
	  > $(NETLIST_DIR)/synth.log 2>&1 \
	  || { tail -n 30 $(NETLIST_DIR)/synth.log; echo "synth $(NETLIST_LABEL): FAILED"; exit 1; }

$(NETLIST_DIR)/cells.v: dv/netlist/gen_cells.sh syn/config.mk
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(@D)
	@libs=$$($(NETLIST_ENV) $(NETLIST_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p'); \
	dont_use=$$($(NETLIST_ENV) $(NETLIST_FLOW) print-DONT_USE_CELLS | sed -n 's/^DONT_USE_CELLS: //p'); \
	[ -n "$$libs" ] || { echo "cell models: the flow named no Liberty file"; exit 1; }; \
	dv/netlist/gen_cells.sh $@ "$$dont_use" $$libs

# Every cell is written out as its function before Verilator reads the
# netlist. Inlining the cell instances itself took Verilator 2.2 times the
# time and 2.6 times the memory on 87,000 cells, and the gap grows with the
# count.
$(NETLIST_DIR)/lane.v: $(NETLIST_V) $(NETLIST_DIR)/cells.v dv/netlist/expand_cells.py
	@python3 dv/netlist/expand_cells.py $(NETLIST_DIR)/cells.v $< $@

# Verilator holds a copy of a module's logic for every instance while it
# works, about 60 MB per instance of the ACS step, although it writes the code
# once. The modules repeated 32 or 64 times are therefore built once each as a
# library, as the full-width lane does with the MLSE block.
$(NETLIST_SPLIT)/lane.v: $(NETLIST_DIR)/lane.v dv/netlist/split_libs.py
	@python3 dv/netlist/split_libs.py $< $(@D) $(NETLIST_LIBS)

define netlist_lib
$(NETLIST_DIR)/lib_$(1)/lib$(1).a: $(NETLIST_SPLIT)/lane.v
	@rm -f $$@
	@echo "build netlist library $(1)"
	+@{ verilator $(VL_LIB_FLAGS) --timescale 1ns/10ps --lib-create $(1) --top-module $(1) -Mdir $$(@D) \
	    $(abspath $(NETLIST_SPLIT)/$(1).v) && $(MAKE) --no-print-directory -C $$(@D) -f V$(1).mk $(vl_jobs); } \
	  > $$(@D).log 2>&1 || { tail -n 40 $$(@D).log; echo "build netlist library $(1): FAILED, log $$(@D).log"; exit 1; }
endef
$(foreach m,$(NETLIST_LIBS),$(eval $(call netlist_lib,$(m))))

$(NETLIST_DIR)/netlist.vlt: $(NETLIST_V) dv/netlist/gen_vlt.py
	@python3 dv/netlist/gen_vlt.py $< dm_lane $@

$(NETLIST_SIM): $(NETLIST_SPLIT)/lane.v $(NETLIST_LIB_A) $(NETLIST_DIR)/netlist.vlt dv/netlist/fakeregfile_64x64.sv \
                rtl/pkg/dm_pkg.sv $(TB_F) $(MODEL_OBJS) $(SIM_VLT) $$(wildcard $$(TB_SRCS))
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build tb_lane on the netlist of $(NETLIST_LABEL): log $(@D)/build.log"
	+@{ /usr/bin/time -v -o $(@D)/verilator_usage.txt verilator $(VL_SIM_FLAGS) --top-module tb_lane \
	    -Mdir $(@D)/obj -o $(abspath $@) +define+DM_NETLIST +define+TB_LANES=32 $(NETLIST_TB_OPT) \
	    --timescale 1ns/10ps \
	    $(NETLIST_SRCS) $(call f_opt,$(TB_F)) $(abspath $(MODEL_OBJS)) \
	  && /usr/bin/time -v -o $(@D)/compile_usage.txt \
	    $(MAKE) --no-print-directory -C $(@D)/obj -f Vtb_lane.mk $(vl_jobs); } > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; echo "build tb_lane on the netlist: FAILED, log $(@D)/build.log"; exit 1; }

$(NETLIST_RUNS)/%.res: FORCE $(NETLIST_SIM)
	@$(call run_sim,$(NETLIST_SIM),$(call NETLIST_ARGS,$*),$(NETLIST_TIMEOUT))

netlist-test: FORCE
	@$(MAKE) --no-print-directory $(NETLIST_RUNS)/$(NETLIST_TEST).res
	@echo "netlist $(NETLIST_V)"
	@echo "synthesis $$($(call usage,$(NETLIST_DIR)/synth_usage.txt))," \
	  "$$(awk '/=== design hierarchy ===/ { found = 1 } found && $$3 == "dm_lane" { print $$1; exit }' $(NETLIST_STAT))" \
	  "cells in the lane with every instance counted"
	@echo "Verilator $$($(call usage,$(NETLIST_DIR)/verilator_usage.txt))," \
	  "$$(cat $(NETLIST_DIR)/obj/*.cpp $(NETLIST_DIR)/obj/*.h | wc -c | awk '{ printf "%.0f", $$1 / 1e6 }') MB of C++"
	@echo "C++ compile $$($(call usage,$(NETLIST_DIR)/compile_usage.txt))"
	@log=$(NETLIST_RUNS)/$(NETLIST_TEST).log; \
	cycles=$$(sed -n -E 's/^SUMMARY netlist.* ([0-9]+) cycles$$/\1/p' $$log); \
	cpu=$$(sed -n -E 's/^- Verilator: cpu ([0-9.]+) s.*/\1/p' $$log); \
	if [ -n "$$cycles" ] && [ -n "$$cpu" ]; then \
	  echo "run $$cycles cycles, $$(awk -v c=$$cycles -v s=$$cpu 'BEGIN { printf "%.0f", c / s }') cycles per CPU second"; \
	else echo "run: cycle count or CPU time missing from $$log"; fi; \
	grep -E '^(SUMMARY|FIGURE)' $$log || true
	@result=$$(cat $(NETLIST_RUNS)/$(NETLIST_TEST).res); echo "$$result  $(notdir $(NETLIST_RUNS))/$(NETLIST_TEST)"; \
	[ "$$result" = PASS ]

# ---- Transmit netlist test ---------------------------------------------------

# The transmit lane at width 32 goes through the same synthesis step, and the
# transmit testbench runs one of its width-32 tests on the netlist. The netlist
# top is renamed dm_tx_lane_netlist and dv/netlist/dm_tx_lane_shell.sv takes
# the name dm_tx_lane, because the testbench sets LANE_WIDTH on the lane. The
# testbench compares the ports only, so it needs no netlist build of its own.
# The cell models are those of the receive netlist test. Outside CI.
NETLIST_TX_DIR     := $(BUILD)/netlist_tx
NETLIST_TX_V       := $(abspath $(NETLIST_TX_DIR))/orfs/results/asap7/dm_tx_lane_w32/base/1_2_yosys.v
NETLIST_TX_STAT    := $(abspath $(NETLIST_TX_DIR))/orfs/reports/asap7/dm_tx_lane_w32/base/synth_stat.txt
NETLIST_TX_SIM     := $(NETLIST_TX_DIR)/sim
NETLIST_TX_TEST    ?= tx_stream
NETLIST_TX_TIMEOUT ?= 3600
NETLIST_TX_ENV      = SYN_TOP=dm_tx_lane SYN_WIDTH=32 SYN_TAG= SYN_SRCS="$(TX_SRCS)"
NETLIST_TX_FLOW     = $(MAKE) --no-print-directory -C $(FLOW_HOME) NUM_CORES=$(SYN_THREADS) \
                      DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(NETLIST_TX_DIR))/orfs
NETLIST_TX_SRCS     = $(abspath $(NETLIST_TX_DIR)/netlist.vlt rtl/pkg/dm_pkg.sv rtl/pkg/dm_tx_pkg.sv \
                        dv/netlist/dm_tx_lane_shell.sv $(NETLIST_TX_DIR)/lane.v)

$(NETLIST_TX_V): $(TX_RTL_F) $$(wildcard $$(TX_SRCS)) syn/config.mk syn/constraint.sdc syn/canonicalize.tcl
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(NETLIST_TX_DIR)/orfs
	@mkdir -p $(NETLIST_TX_DIR)
	@echo "synth dm_tx_lane LANE_WIDTH=32: log $(NETLIST_TX_DIR)/synth.log"
	@$(NETLIST_TX_ENV) /usr/bin/time -v -o $(NETLIST_TX_DIR)/synth_usage.txt $(NETLIST_TX_FLOW) synth \
	  > $(NETLIST_TX_DIR)/synth.log 2>&1 \
	  || { tail -n 30 $(NETLIST_TX_DIR)/synth.log; echo "synth dm_tx_lane LANE_WIDTH=32: FAILED"; exit 1; }

$(NETLIST_TX_DIR)/lane.v: $(NETLIST_TX_V) $(NETLIST_DIR)/cells.v dv/netlist/expand_cells.py
	@python3 dv/netlist/expand_cells.py $(NETLIST_DIR)/cells.v $< $@.tmp
	@grep -q -E '^module dm_tx_lane\(' $@.tmp || { echo "$@: no module dm_tx_lane in the netlist"; exit 1; }
	@sed -E 's/^module dm_tx_lane\(/module dm_tx_lane_netlist(/' $@.tmp > $@
	@rm -f $@.tmp

$(NETLIST_TX_DIR)/netlist.vlt: $(NETLIST_TX_DIR)/lane.v dv/netlist/gen_vlt.py
	@python3 dv/netlist/gen_vlt.py $< dm_tx_lane_netlist $@

$(NETLIST_TX_SIM): $(NETLIST_TX_DIR)/lane.v $(NETLIST_TX_DIR)/netlist.vlt dv/netlist/dm_tx_lane_shell.sv \
                   rtl/pkg/dm_pkg.sv rtl/pkg/dm_tx_pkg.sv $(TX_TB_F) $(MODEL_OBJS) $(SIM_VLT) \
                   $$(wildcard $$(TX_TB_SRCS))
	@test -n "$(TX_TB_F)" || { echo "build tb_tx_lane on the netlist: no transmit testbench list"; exit 1; }
	@mkdir -p $(@D)
	@rm -f $@
	@echo "build tb_tx_lane on the netlist: log $(@D)/build.log"
	+@{ /usr/bin/time -v -o $(@D)/verilator_usage.txt verilator $(VL_SIM_FLAGS) --top-module tb_tx_lane \
	    -Mdir $(@D)/obj -o $(abspath $@) +define+DM_NETLIST +define+TB_LANES=32 --timescale 1ns/10ps \
	    $(NETLIST_TX_SRCS) $(call f_opt,$(TX_TB_F)) $(abspath $(MODEL_OBJS)) \
	  && /usr/bin/time -v -o $(@D)/compile_usage.txt \
	    $(MAKE) --no-print-directory -C $(@D)/obj -f Vtb_tx_lane.mk $(vl_jobs); } > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; echo "build tb_tx_lane on the netlist: FAILED, log $(@D)/build.log"; exit 1; }

$(BUILD)/test/netlist_tx/%.res: FORCE $(NETLIST_TX_SIM)
	@$(call run_sim,$(NETLIST_TX_SIM),$(call tx_test_args,$*),$(NETLIST_TX_TIMEOUT))

netlist-test-tx: FORCE
	@$(MAKE) --no-print-directory $(BUILD)/test/netlist_tx/$(NETLIST_TX_TEST).res
	@echo "netlist $(NETLIST_TX_V)"
	@echo "synthesis $$($(call usage,$(NETLIST_TX_DIR)/synth_usage.txt))," \
	  "$$(awk '/=== design hierarchy ===/ { found = 1 } found && $$3 == "dm_tx_lane" { print $$1; exit }' $(NETLIST_TX_STAT))" \
	  "cells in the lane with every instance counted"
	@echo "Verilator $$($(call usage,$(NETLIST_TX_DIR)/verilator_usage.txt))," \
	  "C++ compile $$($(call usage,$(NETLIST_TX_DIR)/compile_usage.txt))"
	@grep -E '^(SUMMARY|FIGURE)' $(BUILD)/test/netlist_tx/$(NETLIST_TX_TEST).log || true
	@result=$$(cat $(BUILD)/test/netlist_tx/$(NETLIST_TX_TEST).res); echo "$$result  netlist_tx/$(NETLIST_TX_TEST)"; \
	[ "$$result" = PASS ]

# ---- Reset from unknown values ------------------------------------------------

# Every unit of the layout list is synthesized by the stock flow at its layout
# width and simulated as a netlist in Icarus with the PDK cell models, starting
# from X. The resets are held low for XCHECK_RESET cycles with every input at
# a seeded random value, and the outputs of the unit named in
# dv/xcheck/controls.txt must carry no X or Z bit in any of the XCHECK_WINDOW
# cycles from the release. Each netlist runs twice, once with every input
# redrawn in every cycle and once with each input redrawn at random about
# every 32 cycles. xcheck-lane does the same for dm_lane at width 32, from
# XCHECK_LANE_NETLIST when that is given, over a shorter window with the
# first stimulus only to bound its run time. In make xcheck Icarus takes
# about 11 KB per cell to elaborate a unit, so the lane (about two million
# cells) is expected to stop at the XCHECK_MEM_GB limit. Outside CI.
XCHECK_RESET        ?= 16
XCHECK_WINDOW       ?= 2000
XCHECK_LANE_WINDOW  ?= 200
XCHECK_SEED         ?= 1
XCHECK_THREADS      ?= 3
XCHECK_MEM_GB       ?= 10
XCHECK_TIMEOUT      ?= 1800
XCHECK_LANE_NETLIST ?=
XCHECK_DIR          := $(BUILD)/xcheck
XCHECK_CELL_DIR      = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
XCHECK_CELLS         = $(addprefix $(XCHECK_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
                         OA_RVT_TT_201020.v SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v)
XCHECK_MODELS       := $(abspath rtl/common/fakeregfile_64x64.sv)
xcheck_flow          = $(MAKE) --no-print-directory -C $(FLOW_HOME) NUM_CORES=$(XCHECK_THREADS) \
                       DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(XCHECK_DIR))/orfs
xcheck_netlist       = $(XCHECK_DIR)/orfs/results/asap7/$(1)/base/1_2_yosys.v
xcheck_sim           = python3 dv/xcheck/xcheck.py --controls dv/xcheck/controls.txt \
                       --reset $(XCHECK_RESET) --seed $(XCHECK_SEED) \
                       --mem-gb $(XCHECK_MEM_GB) --timeout $(XCHECK_TIMEOUT) \
                       --cells "$(XCHECK_CELLS)" --models "$(XCHECK_MODELS)"

# Arguments: name, wrapper, width, stubs, sources beyond the lane list, states
define xcheck_unit
XCHECK_ROWS += $(XCHECK_DIR)/$(1)/row.md
.PHONY: xcheck-$(1)
xcheck-$(1): FORCE
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(XCHECK_DIR)/$(1) $(XCHECK_DIR)/orfs/{logs,objects,reports,results}/asap7/$(call syn_name,$(2),$(3),$(call pnr_tag,$(4),$(6)))
	@mkdir -p $(XCHECK_DIR)/$(1)
	@echo "xcheck $(1): synthesis log $(XCHECK_DIR)/$(1)/synth.log"
	@$(call pnr_env,$(1),$(2),$(3),$(4),$(5),$(6)) \
	  $(xcheck_flow) synth > $(XCHECK_DIR)/$(1)/synth.log 2>&1 \
	  || { tail -n 30 $(XCHECK_DIR)/$(1)/synth.log; echo "xcheck $(1): synthesis FAILED"; \
	       echo "| $(1) | $(2) LANES=$(3)$(if $(6), STATES=$(6)) | - | - | - | - | - | synthesis FAILED | - | - | - | - |" > $(XCHECK_DIR)/$(1)/row.md; exit 1; }
	@$(xcheck_sim) --unit $(1) --top $(2) --size "$(call pnr_size,$(2),$(3),$(4),$(6))" --window $(XCHECK_WINDOW) \
	  --netlist $(call xcheck_netlist,$(call syn_name,$(2),$(3),$(call pnr_tag,$(4),$(6)))) --work $(XCHECK_DIR)/$(1)
endef
$(foreach unit,$(PNR_UNITS),$(eval $(call xcheck_unit,$(unit),$(pnr_wrapper_$(unit)),$(pnr_width_$(unit)),$(pnr_stubs_$(unit)),$(pnr_extra_$(unit)),$(pnr_states_$(unit)))))

# Adaptation and calibration are laid out in two parts each, and they are
# also checked whole at width 32, with every part driven by its real neighbour
# rather than by a stub.
XCHECK_UNITS := $(PNR_UNITS) adapt_whole tical_whole
$(eval $(call xcheck_unit,adapt_whole,dm_adapt_wrap,32,,))
$(eval $(call xcheck_unit,tical_whole,dm_tical_wrap,32,,rtl/tical/*.sv rtl/if/dm_tical_csr_if.sv))

# The transmit lane is small enough to check whole at width 32 over the full
# window with both stimuli, from the netlist of netlist-test-tx.
XCHECK_UNITS += tx_lane
XCHECK_ROWS  += $(XCHECK_DIR)/tx_lane/row.md

xcheck-tx_lane: FORCE
	@$(MAKE) --no-print-directory $(NETLIST_TX_V)
	@rm -rf $(XCHECK_DIR)/tx_lane
	@mkdir -p $(XCHECK_DIR)/tx_lane
	@$(xcheck_sim) --unit tx_lane --top dm_tx_lane --size "dm_tx_lane LANE_WIDTH=32" --window $(XCHECK_WINDOW) \
	  --netlist $(NETLIST_TX_V) --work $(XCHECK_DIR)/tx_lane

xcheck: FORCE
	@rc=0; for unit in $(XCHECK_UNITS); do \
	  $(MAKE) --no-print-directory xcheck-$$unit || { echo "xcheck-$$unit: FAILED"; rc=1; }; \
	done; \
	python3 dv/xcheck/xcheck.py --table $(XCHECK_ROWS) | tee $(XCHECK_DIR)/units.md || rc=1; \
	exit $$rc

# MLSE_STATES=8 checks the eight-state lane under its own name, from the
# netlist of make netlist-test MLSE_STATES=8 when XCHECK_LANE_NETLIST names it.
XCHECK_LANE      := lane$(if $(syn_states_tag),_$(syn_states_tag))

xcheck-lane: FORCE
	@mkdir -p $(XCHECK_DIR)/$(XCHECK_LANE)
	@if [ -z "$(XCHECK_LANE_NETLIST)" ]; then \
	  test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }; \
	  echo "xcheck $(XCHECK_LANE): synthesis log $(XCHECK_DIR)/$(XCHECK_LANE)/synth.log"; \
	  SYN_TOP=dm_lane SYN_WIDTH=32 SYN_TAG=$(syn_states_tag) $(syn_states_env) SYN_SRCS="$(RTL_SRCS)" \
	    $(SYN_USAGE) -o $(XCHECK_DIR)/$(XCHECK_LANE)/synth_usage.txt \
	    $(xcheck_flow) synth > $(XCHECK_DIR)/$(XCHECK_LANE)/synth.log 2>&1 \
	    || { tail -n 30 $(XCHECK_DIR)/$(XCHECK_LANE)/synth.log; echo "xcheck $(XCHECK_LANE): synthesis FAILED"; exit 1; }; \
	fi
	@$(xcheck_sim) --unit $(XCHECK_LANE) --top dm_lane --size "$(NETLIST_LABEL)" --no-flops \
	  --window $(XCHECK_LANE_WINDOW) --stimulus toggle \
	  --netlist $(or $(XCHECK_LANE_NETLIST),$(call xcheck_netlist,$(NETLIST_NAME))) --work $(XCHECK_DIR)/$(XCHECK_LANE)

# ---- Reference points --------------------------------------------------------

# Target alpha and SNR per channel profile at which the double-precision MLSE
# receiver gives a BER of 1e-4. The BER tests read the committed file. Outside
# CI.
$(BUILD)/model/gen_snr_points: dv/model/gen_snr_points.c $(MODEL_OBJS)
	gcc $(MODEL_CFLAGS) -o $@ $^ -lm

snr-points: $(BUILD)/model/gen_snr_points
	$< dv/tests/cases/snr_points.txt

# Reset values of the FFE preset list, an MMSE family on a parametric
# channel. gen_presets --check dv/tests/cases/snr_points.txt prints the
# lock-test figures on the channel profiles. Outside CI.
$(BUILD)/model/gen_presets: dv/model/gen_presets.c $(MODEL_OBJS)
	gcc $(MODEL_CFLAGS) -o $@ $^ -lm

presets: $(BUILD)/model/gen_presets
	$< rtl/pkg/dm_preset_pkg.sv dv/model/dm_presets.h

# Target alpha and beta and the SNR for 1e-4 of the eight-state receiver per
# profile, with the gain over the four-state points, the minimum-MSE beta and
# the absolute-error metric. The profiles run in parallel. Outside CI.
SNR8_DIR := $(BUILD)/snr_points_8

$(BUILD)/model/gen_snr_points8: dv/model/gen_snr_points8.c $(MODEL_OBJS)
	gcc $(MODEL_CFLAGS) -o $@ $^ -lm

snr-points-8: $(BUILD)/model/gen_snr_points8
	@mkdir -p $(SNR8_DIR)
	@pids=""; for profile in 0 1 2; do \
	  nice -n 5 $< dv/tests/cases/snr_points.txt $$profile > $(SNR8_DIR)/row_$$profile.txt \
	    2> $(SNR8_DIR)/profile_$$profile.log & pids="$$pids $$!"; \
	done; rc=0; for pid in $$pids; do wait $$pid || rc=1; done; \
	if [ $$rc -ne 0 ]; then echo "snr-points-8: FAILED, logs in $(SNR8_DIR)"; exit 1; fi
	@{ $< dv/tests/cases/snr_points.txt; cat $(SNR8_DIR)/row_0.txt $(SNR8_DIR)/row_1.txt \
	   $(SNR8_DIR)/row_2.txt; } > dv/tests/cases/snr_points_8.txt

# Integer Viterbi on the lane's y and level table at each SNR point, with the
# branch-metric clip and every SHIFT against the plain squared error. Outside
# CI.
$(BUILD)/model/mlse_scale: dv/model/mlse_scale.c $(MODEL_OBJS)
	gcc $(MODEL_CFLAGS) -o $@ $^ -lm

mlse-scale: $(BUILD)/model/mlse_scale
	$<

# Closed-loop acquisition of the bit-true model on the channel model, at full
# width, as a sweep of phase and offset on each profile. Outside CI.
$(BUILD)/model/run_loops: dv/model/run_loops.c $(MODEL_OBJS)
	gcc $(MODEL_CFLAGS) -o $@ $^ -lm

# Acquisition sweep of the bit-true model in closed loop at full width. Every
# run starts at a uniform phase and offset, and the ends of the offset range
# and the small offsets 0, +-1, +-3 and +-10 ppm, at which the phase of an
# unlocked lane barely turns, get their own runs. The registers keep their
# reset values apart from the cold-start settings of the datasheet, which are
# the same on every profile. Each profile is split into ACQ_PARTS processes,
# at most ACQ_JOBS at a time, and the figures are taken from their run lines.
# ACQ_STATES selects the MLSE_STATES of the model, and with 8 the SNR points
# of the eight-state receiver. ACQ_ARGS passes further options, such as
# --reg ADAPT_CTRL=0x383386C6.
ACQ_STATES ?= 4
ACQ_RUNS   ?= 180
ACQ_ENDS   ?= 5
ACQ_SMALL  ?= 2
ACQ_SEED   ?= 1001
ACQ_PARTS  ?= 5
ACQ_JOBS   ?= 5
ACQ_DIR    ?= $(BUILD)/acq$(filter-out 4,$(ACQ_STATES))
ACQ_ARGS   ?=

acq-model: $(BUILD)/model/run_loops
	@mkdir -p $(ACQ_DIR)
	@rm -f $(ACQ_DIR)/profile_*.log
	@for profile in 0 1 2; do for part in $$(seq 0 $$(($(ACQ_PARTS) - 1))); do echo $$profile $$part; done; done | \
	  xargs -P $(ACQ_JOBS) -n 2 sh -c 'nice -n 10 $< --states $(ACQ_STATES) --profile $$0 --sweep $(ACQ_RUNS) \
	    --ends $(ACQ_ENDS) --small $(ACQ_SMALL) --seed $(ACQ_SEED) --part $$1/$(ACQ_PARTS) $(ACQ_ARGS) \
	    > $(ACQ_DIR)/profile_$$0_part_$$1.log 2>&1; [ $$? -le 1 ]'; rc=$$?; \
	echo "Lock time in cycles from the lane enable (limit 60000), BER after lock over 2e6 bits (limit 1e-3)"; \
	echo "R longest ranking, E longest failed preset search, F runs whose first-ranked preset failed"; \
	printf '%-8s %5s %6s %8s %8s %8s %8s  %4s %5s %6s  %-9s %5s %5s %4s\n' profile runs missed p50 p90 \
	  p99 worst seed phase ppm "worst BER" R E F; \
	for profile in 0 1 2; do \
	  $< --states $(ACQ_STATES) --profile $$profile --summary "$(ACQ_DIR)/profile_$${profile}_part_*.log" \
	    > $(ACQ_DIR)/profile_$$profile.log || rc=1; \
	  grep -q '^table ' $(ACQ_DIR)/profile_$$profile.log || { echo "profile $$profile: no result"; rc=1; }; \
	  sed -n 's/^table //p' $(ACQ_DIR)/profile_$$profile.log; \
	done; \
	echo "Runs per lock-time bin in thousands of cycles, the last bin above 60 or no lock"; \
	printf '%-8s' profile; for bin in 0 5 10 15 20 25 30 35 40 45 50 55 60+; do printf ' %5s' $$bin; done; echo; \
	for profile in 0 1 2; do sed -n 's/^hist  //p' $(ACQ_DIR)/profile_$$profile.log; done; \
	grep -h 'MISS' $(ACQ_DIR)/profile_*_part_*.log || true; \
	[ $$rc -eq 0 ]

# BER against alpha and sampling phase in the double-precision model, one
# process per profile, with the rest points of the alpha and clock-recovery
# criteria, then the long-profile own loops of the bit-true model at both
# widths. alpha_table.py prints the tables and fails on any line it cannot
# parse. Outside CI.
$(BUILD)/model/alpha_model: dv/model/alpha_model.c $(MODEL_OBJS)
	gcc $(MODEL_CFLAGS) -o $@ $^ -lm

$(BUILD)/model/width_loops: dv/model/width_loops.c $(MODEL_OBJS)
	gcc $(MODEL_CFLAGS) -o $@ $^ -lm

ALPHA_DIR    ?= $(BUILD)/alpha
WIDTH_RUNS   := 224:on:0 32:on:0 224:off:0 32:off:0 224:on:1 224:on:2

alpha-model: $(BUILD)/model/alpha_model $(BUILD)/model/width_loops
	@mkdir -p $(ALPHA_DIR)
	@pids=""; for profile in 0 1 2; do \
	  nice -n 10 $< dv/tests/cases/snr_points.txt $$profile > $(ALPHA_DIR)/profile_$$profile.log & \
	  pids="$$pids $$!"; \
	done; rc=0; \
	for run in $(WIDTH_RUNS); do \
	  set -- $$(echo $$run | tr : ' '); \
	  nice -n 10 $(BUILD)/model/width_loops --lanes $$1 --jitter $$2 --track-shift $$3 || rc=1; \
	done > $(ALPHA_DIR)/width.log; \
	for pid in $$pids; do wait $$pid || rc=1; done; \
	python3 dv/model/alpha_table.py $(ALPHA_DIR) || rc=1; \
	[ $$rc -eq 0 ]

# Jitter transfer of the bit-true clock recovery at full width, locked from
# the cold-start settings under adaptation ownership, with sinusoidal jitter
# swept across the loop bandwidth. Each of JITTER_PROFILES runs in its own
# process, at most JITTER_JOBS at a time, on the MLSE_STATES build that
# JITTER_STATES gives. JITTER_ARGS passes further options, such as --gain.
# Outside CI.
JITTER_STATES   ?= 4
JITTER_PROFILES ?= 0 1 2
JITTER_JOBS     ?= 3
JITTER_ARGS     ?=
JITTER_DIR      ?= $(BUILD)/jitter$(filter-out 4,$(JITTER_STATES))

$(BUILD)/model/jitter_model: dv/model/jitter_model.c $(MODEL_OBJS)
	gcc $(MODEL_CFLAGS) -o $@ $^ -lm

jitter-model: $(BUILD)/model/jitter_model
	@mkdir -p $(JITTER_DIR)
	@rm -f $(JITTER_DIR)/profile_*.log
	@rc=0; for profile in $(JITTER_PROFILES); do echo $$profile; done | \
	  xargs -P $(JITTER_JOBS) -n 1 sh -c 'nice -n 10 $< --states $(JITTER_STATES) --profile $$0 $(JITTER_ARGS) \
	    > $(JITTER_DIR)/profile_$$0.log 2>&1' || rc=1; \
	for profile in $(JITTER_PROFILES); do \
	  echo "---- profile $$profile"; cat $(JITTER_DIR)/profile_$$profile.log; \
	  grep -q '^peak ' $(JITTER_DIR)/profile_$$profile.log || { echo "profile $$profile: no result"; rc=1; }; \
	done; \
	[ $$rc -eq 0 ]

# ---- Mutants -----------------------------------------------------------------

mutants: FORCE
	@test -f dv/mutants/mutants.tsv || { echo "dv/mutants/mutants.tsv is missing, draw it with dv/mutants/draw.sh"; exit 1; }
	dv/mutants/run.sh

FORCE:

# ---- Loopback ----------------------------------------------------------------

# The transmit lane drives the receive lane through the DAC, channel and ADC
# models, both at width 32. The two lanes share dm_pkg, so their file lists
# are joined into one with every file once.
LOOPBACK_F       := dv/loopback/tb_loopback.f
LOOPBACK_LIST    := dv/tests/loopback.list
LOOPBACK_SIM     := $(BUILD)/loopback/sim
LOOPBACK_RTL_F   := $(BUILD)/loopback/rtl.f
LOOPBACK_DIR     := $(BUILD)/test/loopback
LOOPBACK_TIMEOUT ?= 3600
LOOPBACK_LISTS   := rtl/dm_lane.f rtl/dm_tx_lane.f rtl/dm_lane_sva.f rtl/dm_tx_lane_sva.f
LOOPBACK_SRCS     = $(foreach f,$(LOOPBACK_LISTS),$(call f_srcs,$(f)))
LOOPBACK_TESTS   := $(shell awk '!/^[ \t]*(\#|$$)/ { print $$1 }' $(LOOPBACK_LIST) 2>/dev/null)
LOOPBACK_RESULTS := $(foreach t,$(LOOPBACK_TESTS),$(LOOPBACK_DIR)/$(t).res)

$(LOOPBACK_RTL_F): $(LOOPBACK_LISTS)
	@mkdir -p $(@D)
	@printf '%s\n' $(LOOPBACK_SRCS) | awk '!seen[$$0]++' > $@

$(LOOPBACK_SIM): $(LOOPBACK_RTL_F) $(LOOPBACK_F) $(MODEL_OBJS) $(SIM_VLT) \
                 $$(wildcard $$(LOOPBACK_SRCS) $$(call f_all,$(LOOPBACK_F)))
	$(call vl_build,tb_loopback,$@,+define+TB_LANES=32 -f $(abspath $(LOOPBACK_RTL_F)) \
	  $(call f_opt,$(LOOPBACK_F)) $(abspath $(MODEL_OBJS)),tb_loopback)

$(LOOPBACK_RESULTS): $(LOOPBACK_DIR)/%.res: FORCE $(LOOPBACK_SIM)
	@$(call run_sim,$(LOOPBACK_SIM),$(shell awk '$$1 == "$*" { $$1 = ""; print; exit }' $(LOOPBACK_LIST)),$(LOOPBACK_TIMEOUT))

loopback: FORCE
	@rm -rf $(LOOPBACK_DIR)
	@$(MAKE) --no-print-directory -k -j2 $(LOOPBACK_RESULTS) || true
	@fail=0; for name in $(LOOPBACK_TESTS); do \
	  result=$$(cat $(LOOPBACK_DIR)/$$name.res 2>/dev/null || echo "FAIL no result"); \
	  printf '%-5s loopback/%s\n' "$${result%% *}" "$$name"; \
	  [ "$$result" = PASS ] || { fail=1; echo "      $${result#FAIL }, log $(LOOPBACK_DIR)/$$name.log"; }; \
	  sed -n 's/^FIGURE  /      /p' $(LOOPBACK_DIR)/$$name.log 2>/dev/null; \
	done; [ $$fail -eq 0 ]

CHECK_NAMES += $(addprefix loopback/,$(LOOPBACK_TESTS))
test-runs: $(LOOPBACK_RESULTS)
sims: $(LOOPBACK_SIM)
