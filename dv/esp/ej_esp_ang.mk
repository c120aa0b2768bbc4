ESP_ANG_OUT := $(BUILD)/esp_ang
ESP_ANG_RTL := rtl/ej_cordic.v rtl/ej_esp_ang.v
ESP_ANG_TB := dv/formal/ej_cordic_tag_chk.sv dv/esp/tb_esp_ang.sv
ESP_ANG_MODEL := $(filter-out dv/model/ej_model_cli.c dv/model/ej_model_selftest.c,$(wildcard dv/model/*.c))
ESP_ANG_SEED ?= 1

TESTS += test-esp-ang

.PHONY: build-esp-ang test-esp-ang

build-esp-ang: $(ESP_ANG_OUT)/Vtb_esp_ang

$(ESP_ANG_OUT)/Vtb_esp_ang: $(ESP_ANG_RTL) $(ESP_ANG_TB) $(ESP_ANG_MODEL) $(wildcard $(RTL_INC)/*.vh) \
  $(wildcard dv/model/*.h)
	@mkdir -p $(ESP_ANG_OUT)
	$(VERILATOR) $(VFLAGS) -Mdir $(ESP_ANG_OUT) --top-module tb_esp_ang -o Vtb_esp_ang \
	  -CFLAGS "-I$(abspath dv/model)" $(ESP_ANG_RTL) $(ESP_ANG_TB) $(abspath $(ESP_ANG_MODEL))

test-esp-ang: $(ESP_ANG_OUT)/Vtb_esp_ang
	$(ESP_ANG_OUT)/Vtb_esp_ang $(VRUN) +verilator+seed+$(ESP_ANG_SEED) +seed=$(ESP_ANG_SEED) \
	  | tee $(ESP_ANG_OUT)/test.log | tail -n 4
	@grep -q "^PASS tb_esp_ang" $(ESP_ANG_OUT)/test.log
