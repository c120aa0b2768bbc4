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
