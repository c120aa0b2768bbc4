# eigensolver accuracy on the cluster
JAC_EIG_OUT := $(BUILD)/jac_eig
JAC_EIG_DV := $(filter-out dv/jac/tb_jac.sv dv/jac/ej_jac_ref_pkg.sv,$(JAC_DV)) dv/jac/tb_jac_eig.sv
JAC_EIG_JOBS ?= 200

TESTS += test-jac-accuracy

.PHONY: build-jac-accuracy test-jac-accuracy

build-jac-accuracy: $(JAC_EIG_OUT)/Vtb_jac_eig

$(JAC_EIG_OUT)/Vtb_jac_eig: $(JAC_RTL) $(JAC_EIG_DV) $(JAC_MODEL) $(wildcard dv/model/*.h) \
  $(wildcard $(RTL_INC)/*.vh)
	@mkdir -p $(JAC_EIG_OUT)
	$(VERILATOR) $(VFLAGS) -Mdir $(JAC_EIG_OUT) --top-module tb_jac_eig -o Vtb_jac_eig \
	  -CFLAGS "-I$(abspath dv/model)" $(JAC_RTL) $(JAC_EIG_DV) $(abspath $(JAC_MODEL))

# the matrices are those of test-top-accuracy, made by the model's covariance phase
$(JAC_EIG_OUT)/cases.txt: dv/jac/jac_eig_cases.py dv/scen/accuracy.py dv/scen/float_ref.py \
  dv/scen/gen_scenarios.py $(BUILD)/model/libejmodel.so
	@mkdir -p $(JAC_EIG_OUT)
	$(PYTHON) dv/jac/jac_eig_cases.py $@ --lib $(BUILD)/model/libejmodel.so --jobs $(JAC_EIG_JOBS)

test-jac-accuracy: $(JAC_EIG_OUT)/Vtb_jac_eig $(JAC_EIG_OUT)/cases.txt
	@$(JAC_EIG_OUT)/Vtb_jac_eig $(VRUN) +cases=$(JAC_EIG_OUT)/cases.txt >$(JAC_EIG_OUT)/run.log 2>&1; \
	  status=$$?; tail -n 40 $(JAC_EIG_OUT)/run.log; \
	  if [ $$status -ne 0 ] || ! grep -q "^PASS tb_jac_eig" $(JAC_EIG_OUT)/run.log; then \
	    echo "FAIL test-jac-accuracy"; exit 1; fi
