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
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-UNUSEDPARAM \
  -I$(RTL_INC) --x-assign unique --x-initial unique
VRUN := +verilator+rand+reset+2

TESTS :=
MUTANTS :=

.PHONY: all ci lint lint-verilator lint-slang test elab clean
all: lint test elab

include $(sort $(wildcard dv/*/rules.mk))

test: $(TESTS)

lint: lint-verilator lint-slang

# UNUSEDPARAM is off because the shared include files declare every width, code
# and offset, and no single unit uses all of them; other waivers are in rtl/lint.vlt
lint-verilator:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM -I$(RTL_INC) rtl/lint.vlt -f $(RTL_F) --top-module ej_top

lint-slang:
	$(SLANG) -f $(RTL_F) --top ej_top -Wextra --error-limit 50

# no latch, no loop, no undriven or multiply driven net in the whole design
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

ci:
	@dv/ci.sh lint elab $(TESTS) formal coverage $(MUTANTS_EQY) $(MUTANTS)

clean:
	rm -rf $(BUILD)

# synthesis and layout in the OpenROAD flow, outside continuous integration
FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= $(shell nproc)
FLOW_REPORTS = $(abspath $(BUILD)/flow)/reports/asap7/esja_doa/base
FLOW = TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  EJ_ROOT=$(abspath .) WORK_HOME=$(abspath $(BUILD)/flow) NUM_CORES=$(NUM_CORES)

.PHONY: synth pnr
synth:
	$(FLOW) synth
	$(FLOW) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=1_3_sta
	@grep -A1 "Chip area for top module" $(FLOW_REPORTS)/synth_stat.txt
	@syn/operators.sh $(RTL_F) $(FLOW_REPORTS)/synth_mults.txt
	@echo "failing setup endpoints: $$(grep -c VIOLATED $(FLOW_REPORTS)/synth_setup_endpoints.rpt)"
	@syn/unit_paths.sh $(FLOW_REPORTS)/synth_setup_paths.rpt | head -1
	@syn/unit_paths.sh $(FLOW_REPORTS)/synth_unit_paths.rpt

pnr:
	$(FLOW)
