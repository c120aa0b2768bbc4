ESP_PEN_OUT := $(BUILD)/esp_pen
ESP_PEN_RTL := rtl/ej_ram_1r1w.v rtl/ej_mstore.v rtl/ej_rot.v rtl/ej_esp_pen_src.v rtl/ej_esp_pen.v
ESP_PEN_DV := dv/formal/ej_mstore_map_chk.sv dv/jac/ej_mstore_chk.sv dv/rot/ej_rot_chk.sv dv/esp/tb_esp_pen.sv
ESP_PEN_MODEL := $(filter-out dv/model/ej_model_cli.c dv/model/ej_model_selftest.c,$(wildcard dv/model/*.c))
ESP_PEN_SEED ?= 1

TESTS += test-esp-pen

.PHONY: build-esp-pen test-esp-pen

build-esp-pen: $(ESP_PEN_OUT)/Vtb_esp_pen

$(ESP_PEN_OUT)/Vtb_esp_pen: $(ESP_PEN_RTL) $(ESP_PEN_DV) $(ESP_PEN_MODEL) $(wildcard $(RTL_INC)/*.vh) \
  $(wildcard dv/model/*.h)
	@mkdir -p $(ESP_PEN_OUT)
	$(VERILATOR) $(VFLAGS) -Mdir $(ESP_PEN_OUT) --top-module tb_esp_pen -o Vtb_esp_pen \
	  -CFLAGS "-I$(abspath dv/model)" $(ESP_PEN_RTL) $(ESP_PEN_DV) $(abspath $(ESP_PEN_MODEL))

test-esp-pen: $(ESP_PEN_OUT)/Vtb_esp_pen
	$(ESP_PEN_OUT)/Vtb_esp_pen $(VRUN) +seed=$(ESP_PEN_SEED) | tee $(ESP_PEN_OUT)/seed$(ESP_PEN_SEED).log
	@grep -q "^PASS tb_esp_pen" $(ESP_PEN_OUT)/seed$(ESP_PEN_SEED).log
