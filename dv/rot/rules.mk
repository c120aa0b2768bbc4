ROT_DIR := $(BUILD)/rot
ROT_LAYOUT_DIR := $(BUILD)/rot_layout
ROT_DPI ?= $(filter-out %_cli.c %_selftest.c,$(wildcard dv/model/*.c))
ROT_VLTSTD := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
ROT_SEED ?= 1
ROT_SRC := dv/rot/ej_rot_chk.sv dv/rot/tb_rot.sv rtl/ej_rot.v

# the lane count that syn/config.mk gives the layout of ej_rot
ROT_LAYOUT_LANES ?= 2

.PHONY: build-rot build-rot-layout test-rot test-rot-layout
TESTS += test-rot test-rot-layout

# each build has its own model objects, because CI runs the two tests side by side
build-rot: ROT_OUT := $(ROT_DIR)
build-rot-layout: ROT_OUT := $(ROT_LAYOUT_DIR)
build-rot-layout: ROT_PARAMS := -GLANES=$(ROT_LAYOUT_LANES)

# the model is compiled as C so that its DPI functions keep C linkage
build-rot build-rot-layout:
	rm -rf $(ROT_OUT)/model
	mkdir -p $(ROT_OUT)/model
	for source in $(ROT_DPI); do \
	  $(CC) -std=c99 -O2 -I dv/model -I$(ROT_VLTSTD) -c $$source -o $(ROT_OUT)/model/$$(basename $$source .c).o || exit 1; \
	done
	$(VERILATOR) $(VFLAGS) $(ROT_PARAMS) -Mdir $(ROT_OUT) --top-module tb_rot -o tb_rot \
	  $(ROT_SRC) $(abspath $(patsubst %.c,$(ROT_OUT)/model/%.o,$(notdir $(ROT_DPI))))

test-rot: build-rot
	$(ROT_DIR)/tb_rot $(VRUN) +verilator+error+limit+100000 +seed=$(ROT_SEED)

test-rot-layout: build-rot-layout
	$(ROT_LAYOUT_DIR)/tb_rot $(VRUN) +verilator+error+limit+100000 +seed=$(ROT_SEED)
