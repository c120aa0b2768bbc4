VERILATOR_COVERAGE ?= verilator_coverage

COVER_OUT := $(BUILD)/cover
COVER_RUNS := $(abspath $(COVER_OUT))/runs
COVER_UNITS := test-cordic test-rot test-jac test-front test-back test-dma test-jobq
# tests listed as known failures are left out, because a failing run writes no data
COVER_KNOWN := $(shell awk '!/^\#/ {print $$1}' dv/known_failures.txt 2>/dev/null)
COVER_TOP ?= $(filter-out $(COVER_KNOWN),$(TOP_TARGETS))
COVER_TESTS = $(COVER_UNITS) $(COVER_TOP)
COVER_VFLAGS := $(VFLAGS) --coverage-line --coverage-user dv/cover/ej_cover.sv

.PHONY: coverage cover-clean cover-runs cover-inventory

coverage: cover-runs cover-inventory
	$(VERILATOR_COVERAGE) --write $(COVER_OUT)/merged.dat $$(find $(COVER_RUNS) -name '*.dat' | sort)
	$(VERILATOR_COVERAGE) --annotate $(COVER_OUT)/annotated --annotate-min 1 \
	  $(COVER_OUT)/merged.dat >$(COVER_OUT)/annotate.log
	@$(PYTHON) dv/cover/summary.py --merged $(COVER_OUT)/merged.dat \
	  --inventory $(COVER_OUT)/inventory.dat --runs $(COVER_RUNS) --tests $(COVER_TESTS) \
	  --failed $$(cat $(COVER_OUT)/failed.txt) --rtl $(RTL_SRC) $(wildcard $(RTL_INC)/*.vh) \
	  --exclusions dv/cover/exclusions.txt --plan doc/test_plan.rst >$(COVER_OUT)/summary.txt; \
	  status=$$?; cat $(COVER_OUT)/summary.txt; exit $$status

cover-clean:
	rm -rf $(COVER_OUT)

# each testbench is rebuilt by its own rules under $(COVER_OUT) with the coverage options,
# and every run writes its data to a file of its own
cover-runs: cover-clean
	@mkdir -p $(COVER_RUNS)
	@failed=""; \
	for test in $(COVER_TESTS); do \
	  mkdir -p $(COVER_RUNS)/$$test; \
	  echo "run $$test"; \
	  $(MAKE) --no-print-directory BUILD=$(COVER_OUT) VFLAGS='$(COVER_VFLAGS)' \
	    VRUN='$(VRUN) +verilator+coverage+file+$(COVER_RUNS)/'$$test'/seed$$$$seed.dat' \
	    $$test >$(COVER_OUT)/$$test.log 2>&1 || { echo "FAIL $$test"; failed="$$failed $$test"; }; \
	done; \
	echo "$$failed" >$(COVER_OUT)/failed.txt

# the whole design, run for no time, lists the points of every RTL file and cover point,
# so a file or cover point that no test reaches is counted as missed; the summary fails
# without it
cover-inventory: cover-clean
	@mkdir -p $(COVER_OUT)/inventory
	-$(VERILATOR) $(COVER_VFLAGS) --top-module ej_top -Mdir $(COVER_OUT)/inventory -o Vej_top \
	  -f $(RTL_F) >$(COVER_OUT)/inventory.log 2>&1 && \
	  $(COVER_OUT)/inventory/Vej_top +verilator+coverage+file+$(COVER_OUT)/inventory.dat \
	  >>$(COVER_OUT)/inventory.log 2>&1
