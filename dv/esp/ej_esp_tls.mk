ESP_TLS_OUT := $(BUILD)/esp_tls
ESP_TLS_RTL := rtl/ej_ram_1r1w.v rtl/ej_mstore.v rtl/ej_rot.v rtl/ej_cordic.v rtl/ej_esp_tls.v
ESP_TLS_DV := dv/formal/ej_cordic_tag_chk.sv dv/formal/ej_mstore_map_chk.sv \
  dv/jac/ej_mstore_chk.sv dv/esp/tb_esp_tls.sv
ESP_TLS_MODEL := $(filter-out dv/model/ej_model_cli.c dv/model/ej_model_selftest.c,$(wildcard dv/model/*.c))
ESP_TLS_SEEDS ?= 1 2

TESTS += test-esp-tls

.PHONY: build-esp-tls test-esp-tls

build-esp-tls: $(ESP_TLS_OUT)/Vtb_esp_tls

$(ESP_TLS_OUT)/Vtb_esp_tls: $(ESP_TLS_RTL) $(ESP_TLS_DV) $(ESP_TLS_MODEL) $(wildcard dv/model/*.h) \
  $(wildcard $(RTL_INC)/*.vh)
	@mkdir -p $(ESP_TLS_OUT)
	$(VERILATOR) $(VFLAGS) -Mdir $(ESP_TLS_OUT) --top-module tb_esp_tls -o Vtb_esp_tls \
	  -CFLAGS "-I$(abspath dv/model)" $(ESP_TLS_RTL) $(ESP_TLS_DV) $(abspath $(ESP_TLS_MODEL))

test-esp-tls: $(ESP_TLS_OUT)/Vtb_esp_tls
	@for seed in $(ESP_TLS_SEEDS); do \
	  $(ESP_TLS_OUT)/Vtb_esp_tls $(VRUN) +seed=$$seed > $(ESP_TLS_OUT)/seed$$seed.log 2>&1; \
	  status=$$?; grep -A 40 -E "^(PASS|FAIL): " $(ESP_TLS_OUT)/seed$$seed.log || tail -n 20 $(ESP_TLS_OUT)/seed$$seed.log; \
	  [ $$status -eq 0 ] && grep -q "^PASS: " $(ESP_TLS_OUT)/seed$$seed.log || exit 1; \
	done
