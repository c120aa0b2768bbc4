BACK_OUT := $(BUILD)/back
BACK_RTL := rtl/ej_ram_1r1w.v rtl/ej_mstore.v rtl/ej_rot.v rtl/ej_cordic.v rtl/ej_spec_min.v \
  rtl/ej_spec_vbuf.v rtl/ej_spec_rank.v rtl/ej_spec_scan.v rtl/ej_spec_peak.v \
  rtl/ej_spec_issue.v rtl/ej_spec_pair_map.v rtl/ej_spec_pair.v \
  rtl/ej_spec.v rtl/ej_mdl.v rtl/ej_res.v
BACK_TB := dv/formal/ej_cordic_tag_chk.sv dv/formal/ej_mstore_map_chk.sv dv/jac/ej_mstore_chk.sv dv/back/ej_mdl_chk.sv dv/back/ej_spec_chk.sv dv/back/ej_spec_pair_chk.sv \
  dv/dma/ej_res_chk.sv dv/back/ej_back_tb.sv
BACK_MODEL_SRC ?= $(filter-out dv/model/ej_model_cli.c dv/model/ej_model_selftest.c,\
  $(wildcard dv/model/*.c))
BACK_SEEDS ?= 1 2
BACK_RANDOM ?= 40

TESTS += test-back

.PHONY: build-back test-back

build-back: $(BACK_OUT)/Vej_back_tb

$(BACK_OUT)/Vej_back_tb: $(BACK_RTL) $(BACK_TB) $(BACK_MODEL_SRC) $(wildcard $(RTL_INC)/*.vh) \
  $(wildcard dv/model/*.h)
	@mkdir -p $(BACK_OUT)
	$(VERILATOR) $(VFLAGS) --top-module ej_back_tb -Mdir $(BACK_OUT) -o Vej_back_tb \
	  $(BACK_RTL) $(BACK_TB) $(abspath $(BACK_MODEL_SRC))

# the case script searches the plateau job with the model's arithmetic
test-back: $(BACK_OUT)/Vej_back_tb $(BUILD)/model/libejmodel.so
	@for seed in $(BACK_SEEDS); do \
	  $(PYTHON) dv/back/ej_back_cases.py $(BACK_OUT)/cases$$seed.txt --seed $$seed \
	    --random $(BACK_RANDOM) --lib $(BUILD)/model/libejmodel.so \
	    --pairs $(BACK_OUT)/pairs$$seed.txt || exit 1; \
	  $(BACK_OUT)/Vej_back_tb $(VRUN) +verilator+seed+$$seed +seed=$$seed \
	    +cases=$(BACK_OUT)/cases$$seed.txt +pairs=$(BACK_OUT)/pairs$$seed.txt | tee $(BACK_OUT)/seed$$seed.log | tail -n 4; \
	  grep -q "^PASS ej_back_tb" $(BACK_OUT)/seed$$seed.log || exit 1; \
	done
