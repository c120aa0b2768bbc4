FRONT_DIR := $(BUILD)/front
FRONT_SEED ?= 1
FRONT_JOBS ?= 200
FRONT_MODEL_C := $(filter-out %_cli.c %_selftest.c,$(wildcard dv/model/*.c))
FRONT_MODEL_O := $(patsubst dv/model/%.c,$(FRONT_DIR)/model/%.o,$(FRONT_MODEL_C))
FRONT_VLTSTD := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
FRONT_RTL := rtl/ej_ram_1r1w.v rtl/ej_prep_fill.v rtl/ej_prep.v rtl/ej_cov_scale.v rtl/ej_cov_group.v rtl/ej_cov_ops.v rtl/ej_cov.v rtl/ej_rot.v rtl/ej_mstore.v
FRONT_SV := dv/front/ej_prep_chk.sv dv/front/ej_cov_chk.sv dv/jac/ej_mstore_chk.sv dv/front/tb_front.sv

TESTS += test-front

.PHONY: build-front test-front

build-front: $(FRONT_DIR)/Vtb_front

# the model is compiled as C so that its DPI functions keep C linkage
$(FRONT_DIR)/model/%.o: dv/model/%.c $(wildcard dv/model/*.h)
	@mkdir -p $(FRONT_DIR)/model
	$(CC) -std=c99 -O2 -Idv/model -I$(FRONT_VLTSTD) -c $< -o $@

$(FRONT_DIR)/Vtb_front: $(FRONT_RTL) $(FRONT_SV) $(wildcard $(RTL_INC)/*.vh) $(FRONT_MODEL_O)
	@mkdir -p $(FRONT_DIR)
	$(VERILATOR) $(VFLAGS) --top-module tb_front -Mdir $(FRONT_DIR) -o Vtb_front --timescale 1ns/1ps \
	  $(FRONT_RTL) $(FRONT_SV) $(abspath $(FRONT_MODEL_O))

test-front: $(FRONT_DIR)/Vtb_front
	@$(FRONT_DIR)/Vtb_front $(VRUN) +seed=$(FRONT_SEED) +jobs=$(FRONT_JOBS) >$(FRONT_DIR)/run.log 2>&1; \
	  status=$$?; tail -n 40 $(FRONT_DIR)/run.log; \
	  if [ $$status -ne 0 ] || ! grep -q "^PASS tb_front" $(FRONT_DIR)/run.log; then echo "FAIL tb_front"; exit 1; fi
