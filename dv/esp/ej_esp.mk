ESP_OUT := $(BUILD)/esp
ESP_RTL := rtl/ej_ram_1r1w.v rtl/ej_mstore.v rtl/ej_rot.v rtl/ej_cordic.v rtl/ej_esp_tls.v \
  rtl/ej_esp_pen.v rtl/ej_esp_givens.v rtl/ej_esp_qr.v rtl/ej_esp_ang.v rtl/ej_esp.v
ESP_DV := dv/formal/ej_cordic_tag_chk.sv dv/formal/ej_mstore_map_chk.sv dv/jac/ej_mstore_chk.sv \
  dv/esp/tb_esp.sv
ESP_MODEL := $(filter-out dv/model/ej_model_cli.c dv/model/ej_model_selftest.c,$(wildcard dv/model/*.c))
ESP_SEEDS ?= 1 2

TESTS += test-esp

.PHONY: build-esp test-esp

build-esp: $(ESP_OUT)/Vtb_esp

$(ESP_OUT)/Vtb_esp: $(ESP_RTL) $(ESP_DV) $(ESP_MODEL) $(wildcard dv/model/*.h) $(wildcard $(RTL_INC)/*.vh)
	@mkdir -p $(ESP_OUT)
	$(VERILATOR) $(VFLAGS) -Mdir $(ESP_OUT) --top-module tb_esp -o Vtb_esp \
	  -CFLAGS "-I$(abspath dv/model)" $(ESP_RTL) $(ESP_DV) $(abspath $(ESP_MODEL))

test-esp: $(ESP_OUT)/Vtb_esp
	@for seed in $(ESP_SEEDS); do \
	  $(ESP_OUT)/Vtb_esp $(VRUN) +seed=$$seed > $(ESP_OUT)/seed$$seed.log 2>&1; \
	  status=$$?; grep -A 40 -E "^(PASS|FAIL): " $(ESP_OUT)/seed$$seed.log || tail -n 20 $(ESP_OUT)/seed$$seed.log; \
	  [ $$status -eq 0 ] && grep -q "^PASS: " $(ESP_OUT)/seed$$seed.log || exit 1; \
	done
