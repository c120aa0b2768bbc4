BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
JOBS ?= 2

RTL_INC := rtl/include
RTL_F := rtl/ej_top.f
RTL_SRC := $(filter %.v,$(shell cat $(RTL_F)))

# options shared by every testbench
VFLAGS := --binary --timing --assert -j $(JOBS) --output-groups 0 -Wno-fatal -Wno-UNUSEDPARAM \
  -I$(RTL_INC) --x-assign unique --x-initial unique
VRUN := +verilator+rand+reset+2

# every simulation builds the arrays from the register-file macro models
MACRO_MODELS := dv/macros/fakeregfile_32x46.v dv/macros/fakeregfile_64x64.v \
  dv/macros/fakeregfile_128x64.v
VFLAGS += +define+EJ_RAM_MACRO $(MACRO_MODELS) dv/macros/ej_ram_chk.sv

TESTS :=
MUTANTS :=

.PHONY: all ci lint lint-verilator lint-slang test elab clean
all: lint test elab

include $(sort $(wildcard dv/*/rules.mk))
include dv/scen/compat.mk

test: $(TESTS)

# ej_jac and ej_rot are also linted at the reduced sizes of their layouts
lint: lint-verilator lint-slang

# UNUSEDPARAM is off because the shared include files declare every width, code
# and offset, and no single unit uses all of them; other waivers are in rtl/lint.vlt
lint-verilator:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM -I$(RTL_INC) rtl/lint.vlt -f $(RTL_F) --top-module ej_top
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM -I$(RTL_INC) rtl/lint.vlt +define+EJ_RAM_MACRO \
	  -f $(RTL_F) $(MACRO_MODELS) --top-module ej_top
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM -I$(RTL_INC) rtl/lint.vlt -f $(RTL_F) --top-module ej_jac \
	  -GM_MAX=$(JAC_LAYOUT_M_MAX)
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM -I$(RTL_INC) rtl/lint.vlt -f $(RTL_F) --top-module ej_rot \
	  -GLANES=$(ROT_LAYOUT_LANES)

lint-slang:
	$(SLANG) -f $(RTL_F) --top ej_top -Wextra --error-limit 50
	$(SLANG) -D EJ_RAM_MACRO -f $(RTL_F) $(MACRO_MODELS) --top ej_top -Wextra --error-limit 50
	$(SLANG) -f $(RTL_F) --top ej_jac -G M_MAX=$(JAC_LAYOUT_M_MAX) -Wextra --error-limit 50
	$(SLANG) -f $(RTL_F) --top ej_rot -G LANES=$(ROT_LAYOUT_LANES) -Wextra --error-limit 50

# no latch, no loop, no undriven or multiply driven net in the whole design
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -s syn/elab.ys
	$(YOSYS) -q -l $(BUILD)/elab/elab_macro.log -s syn/elab_macro.ys

# testbenches that several checks share are built first, and no check rebuilds them. The
# cordic and rot testbenches are rebuilt by their tests, and are built here only to fill the
# object cache before their mutants start.
CI_LONG_BUILDS = build-top cover-build-top
CI_BUILDS = build-jac build-front build-back build-dma build-jobq build-cordic build-rot model-lib \
  $(filter-out $(CI_LONG_BUILDS),$(COVER_BUILDS))
CI_BUILT = $(TOP_OUT)/Vtb_top $(JAC_OUT)/Vtb_jac $(FRONT_DIR)/Vtb_front $(BACK_OUT)/Vej_back_tb \
  $(DMA_OUT)/Vej_dma_tb $(JOBQ_OUT)/Vej_jobq_tb $(BUILD)/model/libejmodel.so
CI_OWN_BUILDS = test-jac-layout test-rot-layout cover-run-test-cordic cover-run-test-rot test-chain-chk
CI_CHECKS = $(CI_OWN_BUILDS) elab lint \
  $(filter-out $(CI_OWN_BUILDS),$(MUTANTS) $(COVER_RUN_TARGETS) $(TESTS))
CI_TOP_LONGEST = test-top-resolution cover-run-test-top-speed_n8 cover-run-test-top-speed \
  test-top-speed_n8 test-top-speed $(addprefix cover-run-,$(TOP_RANDOM_TARGETS)) $(TOP_RANDOM_TARGETS)
CI_TOP_CHECKS = $(filter $(CI_CHECKS),$(CI_TOP_LONGEST)) \
  $(filter-out $(CI_TOP_LONGEST),$(filter test-top-% cover-run-test-top-%,$(CI_CHECKS)))

# longest checks first; the proofs need no shared build and start at once, and checks of
# the two top-level builds wait for them while the rest run beside them
ci:
	@dv/ci.sh --early "$(FORMAL_TARGETS) $(MUTANTS_EQY)" --long "$(CI_LONG_BUILDS)" \
	  --build "$(CI_BUILDS)" --built "$(CI_BUILT)" --after "$(CI_TOP_CHECKS)" --last cover-report \
	  $(filter-out $(CI_TOP_CHECKS),$(CI_CHECKS))

clean:
	rm -rf $(BUILD)

include syn/rules.mk
