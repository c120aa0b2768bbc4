SBY ?= sby
NPROC ?= $(shell nproc)
FORMAL_OUT := $(BUILD)/formal
FORMAL_NAMES := cordic mstore jac-order jobq
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_NAMES))

.PHONY: formal $(FORMAL_TARGETS)

# the proofs are independent, so they run side by side; sby exits non-zero on a failed,
# undecided, timed-out or broken task
formal:
	$(MAKE) --no-print-directory -k -j$(NPROC) JOBS=1 $(FORMAL_TARGETS)

$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(FORMAL_OUT)
	$(SBY) -f -j $(JOBS) --prefix $(FORMAL_OUT)/$* dv/formal/ej_$(subst -,_,$*)_prop.sby
