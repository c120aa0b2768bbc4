ESP_QR_OUT := $(BUILD)/esp_qr
ESP_QR_RTL := rtl/ej_rot.v rtl/ej_cordic.v rtl/ej_esp_givens.v rtl/ej_esp_qr.v
ESP_QR_TB := dv/formal/ej_cordic_tag_chk.sv dv/esp/tb_esp_qr.sv
ESP_QR_MODEL := $(filter-out dv/model/ej_model_cli.c dv/model/ej_model_selftest.c,$(wildcard dv/model/*.c))
ESP_QR_SEED ?= 1

TESTS += test-esp-qr

.PHONY: build-esp-qr test-esp-qr

build-esp-qr: $(ESP_QR_OUT)/Vtb_esp_qr

$(ESP_QR_OUT)/Vtb_esp_qr: $(ESP_QR_RTL) $(ESP_QR_TB) $(ESP_QR_MODEL) $(wildcard $(RTL_INC)/*.vh) \
  $(wildcard dv/model/*.h)
	@mkdir -p $(ESP_QR_OUT)
	$(VERILATOR) $(VFLAGS) -Mdir $(ESP_QR_OUT) --top-module tb_esp_qr -o Vtb_esp_qr \
	  -CFLAGS "-I$(abspath dv/model)" $(ESP_QR_RTL) $(ESP_QR_TB) $(abspath $(ESP_QR_MODEL))

# the matrices come from the case script, every expected value from the model
test-esp-qr: $(ESP_QR_OUT)/Vtb_esp_qr
	$(PYTHON) dv/esp/ej_esp_qr_cases.py $(ESP_QR_OUT)/cases.txt --seed $(ESP_QR_SEED)
	$(ESP_QR_OUT)/Vtb_esp_qr $(VRUN) +verilator+seed+$(ESP_QR_SEED) +cases=$(ESP_QR_OUT)/cases.txt \
	  | tee $(ESP_QR_OUT)/test.log | tail -n 6
	@grep -q "^PASS tb_esp_qr" $(ESP_QR_OUT)/test.log
