# synthesis, layout and gate-level check in the OpenROAD flow, outside continuous integration
FLOW_HOME ?= /opt/orfs/flow
NUM_CORES ?= $(shell nproc)
FLOW = TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  EJ_ROOT=$(abspath .) NUM_CORES=$(NUM_CORES)

SYN_WORK = $(abspath $(BUILD)/flow)
SYN_REPORTS = $(SYN_WORK)/reports/asap7/ej_top/base
SYN_NETLIST = $(SYN_WORK)/results/asap7/ej_top/base/1_2_yosys.v

# largest first, then the owner multiplexers and the reset synchronizer of
# ej_top; ej_jac and ej_rot are laid out at the reduced sizes that
# syn/config.mk sets
PNR_UNITS := ej_jac ej_esp ej_spec ej_cov ej_rot ej_cordic ej_prep ej_mstore ej_mdl ej_reg \
  ej_jobq ej_dma ej_res ej_top_rot_mux ej_top_ms_mux ej_top_cor_mux ej_rst_sync
UNIT ?= $(PNR_UNITS)

.PHONY: synth pnr pnr-report gls gls-rtl gls-rtl-flops gls-job feedthrough
synth:
	$(FLOW) WORK_HOME=$(SYN_WORK) synth
	$(FLOW) WORK_HOME=$(SYN_WORK) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=1_3_sta
	syn/operators.sh $(RTL_F) $(SYN_REPORTS)/synth_mults.txt > /dev/null
	syn/synth_report.sh $(SYN_REPORTS)
	syn/unit_paths.sh $(SYN_REPORTS)/synth_unit_paths.rpt

# one unit after the other, each from scratch in its own folder, because the
# flow would otherwise reuse stages run with older sources; a unit whose flow
# stops shows up as a failure in the summary
pnr:
	@for unit in $(UNIT); do \
	  echo "layout of $$unit in $(BUILD)/pnr/$$unit"; \
	  rm -rf $(BUILD)/pnr/$$unit; mkdir -p $(BUILD)/pnr/$$unit; \
	  $(FLOW) EJ_UNIT=$$unit WORK_HOME=$(abspath $(BUILD)/pnr)/$$unit > $(BUILD)/pnr/$$unit/flow.log 2>&1 && \
	  $(FLOW) EJ_UNIT=$$unit WORK_HOME=$(abspath $(BUILD)/pnr)/$$unit run \
	    RUN_SCRIPT=$(abspath syn/sta_route.tcl) RUN_LOG_NAME_STEM=6_3_sta >> $(BUILD)/pnr/$$unit/flow.log 2>&1 || \
	    echo "the flow of $$unit stopped, see $(BUILD)/pnr/$$unit/flow.log"; \
	done
	syn/pnr_report.py $(BUILD)/pnr $(UNIT)

pnr-report:
	syn/pnr_report.py $(BUILD)/pnr $(UNIT)

# input ports joined to output ports of a unit by logic alone, at the size of
# its layout, one line per group of inputs that reach the same outputs
FEEDTHROUGH_OUT := $(BUILD)/feedthrough
FEEDTHROUGH_PARAMS_ej_jac = M_MAX $(JAC_LAYOUT_M_MAX)
FEEDTHROUGH_PARAMS_ej_rot = LANES $(ROT_LAYOUT_LANES)

# the owner multiplexers of ej_top are left out, because every path through
# them is one by design and has the glue's budget
feedthrough: $(addprefix $(FEEDTHROUGH_OUT)/,$(addsuffix .txt,$(filter-out ej_top_% ej_rst_sync,$(UNIT))))
	@cat $^

$(FEEDTHROUGH_OUT)/%.txt: syn/feedthrough.tcl $(RTL_SRC) $(wildcard $(RTL_INC)/*.vh) $(MACRO_MODELS)
	@mkdir -p $(@D)
	EJ_UNIT=$* EJ_PARAMS="$(FEEDTHROUGH_PARAMS_$*)" EJ_REPORT=$@ $(YOSYS) -q -l $(@D)/$*.log \
	  -c syn/feedthrough.tcl

# gate-level check of the synthesized netlist, started from unknown state
GLS_OUT := $(BUILD)/gls
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_FLAGS := -g2012 -s gls_tb -I$(RTL_INC)
GLS_ARGS ?=

# the M = 4 job, then jobs 5 and 0 of the file as the two snapshots of one job,
# then the 2-D job of gls_2d.hex (L = LY = 8, M = MY = 6, two sources, K = 2)
gls-job: $(MODEL_OUT)/ej_model_cli
	$(PYTHON) dv/gls/job.py --cfg dv/tests/cases/cfg_default.hex --cases dv/tests/cases/smoke_m4.hex \
	  --job 0 --job 5,0 --job dv/tests/cases/gls_2d.hex:0 --stride=-512 \
	  --model $(MODEL_OUT)/ej_model_cli --out $(GLS_OUT)

gls-rtl: gls-job
	iverilog $(GLS_FLAGS) -DEJ_RAM_MACRO -o $(GLS_OUT)/rtl.vvp -f $(RTL_F) $(MACRO_MODELS) dv/gls/gls_tb.v
	dv/gls/run.sh $(GLS_OUT)/rtl.vvp $(GLS_OUT) $(GLS_ARGS)

# the same jobs with flip-flop arrays, which shows the testbench apart from the macros
gls-rtl-flops: gls-job
	iverilog $(GLS_FLAGS) -o $(GLS_OUT)/rtl_flops.vvp -f $(RTL_F) dv/gls/gls_tb.v
	dv/gls/run.sh $(GLS_OUT)/rtl_flops.vvp $(GLS_OUT) $(GLS_ARGS)

gls: gls-job
	@test -f $(SYN_NETLIST) || { echo "no netlist at $(SYN_NETLIST), run make synth first"; exit 1; }
	iverilog $(GLS_FLAGS) -o $(GLS_OUT)/netlist.vvp $(SYN_NETLIST) $(GLS_CELLS) $(MACRO_MODELS) dv/gls/gls_tb.v
	dv/gls/run.sh $(GLS_OUT)/netlist.vvp $(GLS_OUT) $(GLS_ARGS)
