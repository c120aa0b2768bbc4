BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
JOBS ?= 2

RTL_INC := rtl/include
RTL_F := rtl/ej_top.f
RTL_SRC := $(filter %.v,$(shell cat $(RTL_F)))

# verilator options shared by every testbench
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-UNUSEDPARAM \
  -I$(RTL_INC) --x-assign unique --x-initial unique
VRUN := +verilator+rand+reset+2

TESTS :=

.PHONY: all lint test elab clean
all: lint test elab

include $(sort $(wildcard dv/*/rules.mk))

test: $(TESTS)

lint:
	$(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM -I$(RTL_INC) -f $(RTL_F) --top-module ej_top
	$(SLANG) -f $(RTL_F) --top ej_top -Wextra

clean:
	rm -rf $(BUILD)
