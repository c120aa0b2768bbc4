ROT_DIR := $(BUILD)/rot
ROT_DPI ?= $(filter-out %_cli.c %_selftest.c,$(wildcard dv/model/*.c))
ROT_VLTSTD := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
ROT_SEED ?= 1
ROT_SRC := dv/rot/ej_rot_chk.sv dv/rot/tb_rot.sv rtl/ej_rot.v

.PHONY: build-rot test-rot
TESTS += test-rot

# the model is compiled as C so that its DPI functions keep C linkage
build-rot:
	rm -rf $(ROT_DIR)/model
	mkdir -p $(ROT_DIR)/model
	for source in $(ROT_DPI); do \
	  $(CC) -std=c99 -O2 -I dv/model -I$(ROT_VLTSTD) -c $$source -o $(ROT_DIR)/model/$$(basename $$source .c).o || exit 1; \
	done
	$(VERILATOR) $(VFLAGS) -Mdir $(ROT_DIR) --top-module tb_rot -o tb_rot \
	  $(ROT_SRC) $(abspath $(patsubst %.c,$(ROT_DIR)/model/%.o,$(notdir $(ROT_DPI))))

test-rot: build-rot
	$(ROT_DIR)/tb_rot $(VRUN) +verilator+error+limit+100000 +seed=$(ROT_SEED)
