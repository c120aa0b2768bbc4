CORDIC_DIR := $(BUILD)/cordic
CORDIC_DPI ?= $(filter-out %_cli.c %_selftest.c,$(wildcard dv/model/*.c))
CORDIC_VLTSTD := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd
CORDIC_SEED ?= 1
CORDIC_SRC := dv/formal/ej_cordic_tag_chk.sv dv/cordic/ej_cordic_chk.sv dv/cordic/tb_cordic.sv rtl/ej_cordic.v

.PHONY: build-cordic test-cordic
TESTS += test-cordic

# the model is compiled as C so that its DPI functions keep C linkage
build-cordic:
	rm -rf $(CORDIC_DIR)/model
	mkdir -p $(CORDIC_DIR)/model
	for source in $(CORDIC_DPI); do \
	  $(CC) -std=c99 -O2 -I dv/model -I$(CORDIC_VLTSTD) -c $$source -o $(CORDIC_DIR)/model/$$(basename $$source .c).o || exit 1; \
	done
	$(VERILATOR) $(VFLAGS) -Mdir $(CORDIC_DIR) --top-module tb_cordic -o tb_cordic \
	  $(CORDIC_SRC) $(abspath $(patsubst %.c,$(CORDIC_DIR)/model/%.o,$(notdir $(CORDIC_DPI))))

test-cordic: build-cordic
	$(CORDIC_DIR)/tb_cordic $(VRUN) +verilator+error+limit+100000 +seed=$(CORDIC_SEED)
