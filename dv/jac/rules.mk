JAC_OUT := $(BUILD)/jac
JAC_RTL := rtl/ej_ram_1r1w.v rtl/ej_mstore.v rtl/ej_rot.v rtl/ej_cordic.v rtl/ej_jac_order.v \
  rtl/ej_jac_angle.v rtl/ej_jac_sort.v rtl/ej_jac_rows.v rtl/ej_jac_pass.v \
  rtl/ej_jac.v
JAC_DV := dv/formal/ej_cordic_tag_chk.sv dv/formal/ej_mstore_map_chk.sv dv/formal/ej_jac_order_chk.sv \
  dv/formal/ej_mstore_keep_chk.sv dv/jac/ej_jac_ref_pkg.sv dv/jac/ej_jac_chk.sv dv/jac/ej_mstore_chk.sv \
  dv/jac/tb_jac.sv
JAC_MODEL := $(filter-out dv/model/ej_model_cli.c dv/model/ej_model_selftest.c,$(wildcard dv/model/*.c))

# the cluster is also compared with the reference model of the whole phase
JAC_PLUSARGS ?= +model

# the largest M that syn/config.mk gives the layout of ej_jac
JAC_LAYOUT_OUT := $(BUILD)/jac_layout
JAC_LAYOUT_M_MAX ?= 8

TESTS += test-jac test-jac-layout

.PHONY: build-jac test-jac build-jac-layout test-jac-layout

build-jac: $(JAC_OUT)/Vtb_jac

$(JAC_OUT)/Vtb_jac: $(JAC_RTL) $(JAC_DV) $(JAC_MODEL) $(wildcard dv/model/*.h)
	@mkdir -p $(JAC_OUT)
	$(VERILATOR) $(VFLAGS) -Mdir $(JAC_OUT) --top-module tb_jac -o Vtb_jac \
	  -CFLAGS "-I$(abspath dv/model)" $(JAC_RTL) $(JAC_DV) $(abspath $(JAC_MODEL))

# the jobs from the random state of power-up and the parity faults run on their own
test-jac: $(JAC_OUT)/Vtb_jac
	$(JAC_OUT)/Vtb_jac $(VRUN) +seed=1 +power_up $(JAC_PLUSARGS)
	$(JAC_OUT)/Vtb_jac $(VRUN) +seed=1 +parity $(JAC_PLUSARGS)
	$(JAC_OUT)/Vtb_jac $(VRUN) +seed=1 $(JAC_PLUSARGS)

build-jac-layout: $(JAC_LAYOUT_OUT)/Vtb_jac

$(JAC_LAYOUT_OUT)/Vtb_jac: $(JAC_RTL) $(JAC_DV) $(JAC_MODEL) $(wildcard dv/model/*.h)
	@mkdir -p $(JAC_LAYOUT_OUT)
	$(VERILATOR) $(VFLAGS) -GM_MAX=$(JAC_LAYOUT_M_MAX) -Mdir $(JAC_LAYOUT_OUT) --top-module tb_jac \
	  -o Vtb_jac -CFLAGS "-I$(abspath dv/model)" $(JAC_RTL) $(JAC_DV) $(abspath $(JAC_MODEL))

test-jac-layout: $(JAC_LAYOUT_OUT)/Vtb_jac
	$(JAC_LAYOUT_OUT)/Vtb_jac $(VRUN) +seed=1 +power_up $(JAC_PLUSARGS)
	$(JAC_LAYOUT_OUT)/Vtb_jac $(VRUN) +seed=1 +parity $(JAC_PLUSARGS)
	$(JAC_LAYOUT_OUT)/Vtb_jac $(VRUN) +seed=1 $(JAC_PLUSARGS)

include dv/jac/eig.mk
